// Descriptor store
//
// The writers' done requests drain by round robin into a RAM addressed by entry and chip, and
// each done goes to the table on the edge after its descriptor is written, so the table can
// never mark a chip done before the descriptor is readable. Descriptor reads answer exactly
// two cycles after the request.
module gld_desc_store
  import gld_pkg::*;
#(
    parameter type desc_t = gld_desc_t,
    parameter type done_t = gld_done_t,
    parameter type desc_req_t = gld_desc_req_t
) (
    input logic clk,
    input logic rst_n,

    // Writers
    input  logic  [NumChips-1:0]             done_request_valid,
    output logic  [NumChips-1:0]             done_request_ready,
    input  logic  [NumChips-1:0][EntryW-1:0] done_request_entry,
    input  desc_t [NumChips-1:0]             done_request_desc,

    // Table
    output logic  done_valid,
    output done_t done,

    // Scheduler
    input  logic      desc_req_valid,
    input  desc_req_t desc_req,
    output logic      desc_rsp_valid,
    output desc_t     desc_rsp
);

  localparam int unsigned DescW = $bits(desc_t);
  localparam int unsigned DescAddrW = EntryW + ChipW;
  localparam int unsigned DescDepth = Entries * NumChips;

  logic [ChipW-1:0] grant_index;
  logic grant_valid;
  logic [DescAddrW-1:0] write_address;
  logic [DescAddrW-1:0] read_address;
  logic collision;
  logic read_enable;
  logic [DescW-1:0] read_data;
  logic stage_valid;
  logic stage_bypass;
  desc_t bypass_desc;

  gld_rr_arb #(
      .N(NumChips)
  ) u_done_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (done_request_valid),
      .advance    (1'b1),
      .grant      (done_request_ready),
      .grant_index(grant_index),
      .grant_valid(grant_valid)
  );

  assign write_address = {done_request_entry[grant_index], grant_index};
  assign read_address = {desc_req.entry, desc_req.chip};

  // A read of the descriptor being written takes the write data instead
  assign collision = grant_valid && (write_address == read_address);
  assign read_enable = desc_req_valid && !collision;

  gld_ram_2p #(
      .WIDTH(DescW),
      .DEPTH(DescDepth)
  ) u_descriptors (
      .clk          (clk),
      .write_enable (grant_valid),
      .write_address(write_address),
      .write_data   (done_request_desc[grant_index]),
      .read_enable  (read_enable),
      .read_address (read_address),
      .read_data    (read_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid <= 1'b0;
      done <= '0;
      stage_valid <= 1'b0;
      stage_bypass <= 1'b0;
      desc_rsp_valid <= 1'b0;
    end else begin
      done_valid <= grant_valid;
      if (grant_valid) begin
        done.entry <= done_request_entry[grant_index];
        done.chip  <= grant_index;
      end
      stage_valid <= desc_req_valid;
      stage_bypass <= desc_req_valid && collision;
      desc_rsp_valid <= stage_valid;
    end
  end

  // Response data, not reset
  always_ff @(posedge clk) begin
    if (desc_req_valid && collision) begin
      bypass_desc <= done_request_desc[grant_index];
    end
    if (stage_valid) begin
      desc_rsp <= stage_bypass ? bypass_desc : desc_t'(read_data);
    end
  end

`ifndef SYNTHESIS
  done_after_write_a :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |=> done_valid);

  done_only_after_write_a :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> $past(grant_valid));

  request_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (done_request_valid & ~done_request_ready) != '0 |=> ((done_request_valid &
      $past(
      done_request_valid & ~done_request_ready
  )) == $past(
      done_request_valid & ~done_request_ready
  )));

  response_latency_a :
  assert property (@(posedge clk) disable iff (!rst_n) desc_req_valid |-> ##2 desc_rsp_valid);
`endif

endmodule
