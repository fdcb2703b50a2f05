// Descriptor store
//
// Done requests drain by round robin into a RAM addressed by entry and chip. Each done reaches
// the table on the edge after its descriptor is written, which keeps the table from marking a
// chip done before the descriptor can be read.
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
  localparam int unsigned ReadLatency = 2;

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

  // Read-during-write bypass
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
  // Descriptors written so far
  desc_t written_desc[DescDepth];
  logic [DescDepth-1:0] written_valid;
  desc_t expected_desc;
  logic expected_known;
  logic [DescAddrW-1:0] done_address;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_valid <= '0;
    end else if (grant_valid) begin
      written_valid[write_address] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (grant_valid) begin
      written_desc[write_address] <= done_request_desc[grant_index];
    end
  end

  assign expected_desc  = collision ? done_request_desc[grant_index] : written_desc[read_address];
  assign expected_known = collision || written_valid[read_address];
  assign done_address   = {done.entry, done.chip};

  // Done names the chip granted
  done_matches_grant_a :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> $past(
      done_request_valid & done_request_ready
  ) == (NumChips'(1) << done.chip));

  // Done descriptor readable
  done_readable_a :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> written_valid[done_address]);

  request_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (done_request_valid & ~done_request_ready) != '0 |=> ((done_request_valid &
      $past(
      done_request_valid & ~done_request_ready
  )) == $past(
      done_request_valid & ~done_request_ready
  )));

  // Response is the last descriptor written
  response_data_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_req_valid && expected_known |-> ##ReadLatency desc_rsp_valid && (desc_rsp == $past(
      expected_desc, ReadLatency
  )));
`endif

endmodule
