// Page chain of one fragment writer
//
// We hold the fragment's chain (head page, current page and the bits left in it) and one spare
// page, asked of the allocator while the fragment is open so that a page boundary does not wait
// for a grant. A kept record that does not fit in the current page takes the spare into the
// chain and writes the link entry of the page it leaves, and a closing fragment writes a final
// link entry with no next page. The spare goes back to the allocator once the fragment is no
// longer open.
module gld_page_chain
  import gld_pkg::*;
  import gld_buf_pkg::*;
#(
    parameter int unsigned Chip = 0
) (
    input logic clk,
    input logic rst_n,
    input logic chip_reset,

    // Fragment control
    input  logic                  fragment_active,
    input  logic                  fragment_open,
    input  logic                  fragment_closing,
    input  logic                  fragment_start,
    input  logic                  frag_cut,
    input  logic                  close_now,
    input  logic                  final_link_due,
    input  logic                  keep_record,
    input  logic                  take_page,
    input  logic [RecordLenW-1:0] record_len,
    output logic                  spare_wait,
    output logic                  link_room,
    output logic                  link_final_issue,
    output logic                  link_pending,

    // Chain state
    output logic                 spare_valid,
    output logic                 chain_valid,
    output logic [    PageW-1:0] head_page,
    output logic [    PageW-1:0] current_page,
    output logic [PageRoomW-1:0] page_room,

    // Spare page and quota
    output logic             page_request,
    input  logic             page_grant,
    input  logic [PageW-1:0] page_granted,
    input  logic             page_available,
    input  logic             quota_refused,
    output logic             spare_return_valid,
    input  logic             spare_return_ready,
    output logic [PageW-1:0] spare_return_page,

    // Link table
    output logic            link_write_valid,
    input  logic            link_write_ready,
    output gld_link_write_t link_write,

    // Upset report
    output logic tmr_mismatch
);

  localparam logic [ChipW-1:0] ChipIndex = ChipW'(Chip);

  // Protected groups
  typedef struct packed {
    logic chain_valid;
    logic [PageW-1:0] head_page;
    logic [PageW-1:0] current_page;
    logic [PageRoomW-1:0] page_room;
  } chain_t;

  typedef struct packed {
    logic spare_valid;
    logic [PageW-1:0] spare_page;
  } spare_t;

  typedef struct packed {
    logic link_pending;
    gld_link_write_t link_pending_write;
  } link_t;

  chain_t chain;
  chain_t chain_next;
  spare_t spare;
  spare_t spare_next;
  logic [PageW-1:0] spare_page;
  link_t link;
  link_t link_next;
  gld_link_write_t link_pending_write;
  logic link_take_issue;

  // Copy mismatches
  logic chain_mismatch;
  logic spare_mismatch;
  logic link_mismatch;

  // Link and spare waits
  assign link_room = !link_pending || link_write_ready;
  assign spare_wait = !spare_valid && !frag_cut && !chip_reset && page_available && !quota_refused
      && (page_room < PageRoomW'(RecordMaxW));

  // Link entries
  assign link_take_issue = take_page && chain_valid;
  assign link_final_issue = link_room && chain_valid && (close_now || (fragment_closing
      && final_link_due));

  // Chain
  always_comb begin
    chain_next = chain;

    // Kept record
    if (keep_record) begin
      if (take_page) begin
        chain_next.chain_valid = 1'b1;
        chain_next.current_page = spare_page;
        chain_next.page_room = page_room + PageRoomW'(PageBits) - PageRoomW'(record_len);
        if (!chain_valid) begin
          chain_next.head_page = spare_page;
        end
      end else begin
        chain_next.page_room = page_room - PageRoomW'(record_len);
      end
    end

    // New fragment
    if (fragment_start) begin
      chain_next.chain_valid = 1'b0;
      chain_next.page_room   = '0;
    end
  end

  gld_tmr_reg #(
      .T(chain_t)
  ) u_tmr_chain (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (chain_next),
      .value   (chain),
      .mismatch(chain_mismatch)
  );

  assign chain_valid = chain.chain_valid;
  assign head_page = chain.head_page;
  assign current_page = chain.current_page;
  assign page_room = chain.page_room;

  // Spare page
  assign page_request = fragment_open && !spare_valid && !frag_cut;
  assign spare_return_valid = spare_valid && !fragment_open;
  assign spare_return_page = spare_page;

  always_comb begin
    spare_next = spare;
    if (page_grant) begin
      spare_next.spare_valid = 1'b1;
      spare_next.spare_page  = page_granted;
    end else if (take_page || (spare_return_valid && spare_return_ready)) begin
      spare_next.spare_valid = 1'b0;
    end
  end

  gld_tmr_reg #(
      .T(spare_t)
  ) u_tmr_spare (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (spare_next),
      .value   (spare),
      .mismatch(spare_mismatch)
  );

  assign spare_valid = spare.spare_valid;
  assign spare_page = spare.spare_page;

  // Link write
  assign link_write_valid = link_pending;
  assign link_write = link_pending_write;

  always_comb begin
    link_next = link;
    if (link_take_issue) begin
      link_next.link_pending = 1'b1;
      link_next.link_pending_write = '{
          page: current_page,
          entry: '{owner: ChipIndex, next: spare_page}
      };
    end else if (link_final_issue) begin
      link_next.link_pending = 1'b1;
      link_next.link_pending_write = '{
          page: current_page,
          entry: '{owner: ChipIndex, next: '0}
      };
    end else if (link_write_ready) begin
      link_next.link_pending = 1'b0;
    end
  end

  gld_tmr_reg #(
      .T(link_t)
  ) u_tmr_link (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (link_next),
      .value   (link),
      .mismatch(link_mismatch)
  );

  assign link_pending = link.link_pending;
  assign link_pending_write = link.link_pending_write;

  assign tmr_mismatch = chain_mismatch || spare_mismatch || link_mismatch;

`ifndef SYNTHESIS
  link_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_write_valid && !link_write_ready |=> link_write_valid && $stable(
      link_write
  ));

  // Return withdrawn only on reopen
  spare_return_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      spare_return_valid && !spare_return_ready |=> (spare_return_valid
      && $stable(
      spare_return_page
  )) || (fragment_open && spare_valid && $stable(
      spare_page
  )));

  link_not_overwritten_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_take_issue |-> !link_pending || link_write_ready);

  grant_only_on_request_a :
  assert property (@(posedge clk) disable iff (!rst_n) page_grant |-> page_request);

  // A record needing a page waits for the spare unless the chip is refused
  spare_taken_a :
  assert property (@(posedge clk) disable iff (!rst_n) take_page |-> spare_valid && !page_grant);

  // Spare outside the chain
  spare_not_in_chain_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      spare_valid && chain_valid && fragment_active |-> spare_page != current_page);

  // Page room bound
  page_room_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) page_room <= PageRoomW'(PageBits));
`endif

endmodule
