// Fragment reader
//
// A walker follows each command's page chain through the link table, and a fetcher reads the
// pages' words and frees each page after its last word. Commands queue behind each other to keep
// the next fragment's words back to back. Control state is held in protected registers.
module gld_frag_reader
  import gld_pkg::*;
  import gld_buf_pkg::*;
#(
    parameter type read_cmd_t = gld_read_cmd_t
) (
    input logic clk,
    input logic rst_n,

    // Scheduler
    input  logic                read_cmd_valid,
    output logic                read_cmd_ready,
    input  read_cmd_t           read_cmd,
    output logic                read_valid,
    input  logic                read_ready,
    output logic      [UpW-1:0] read_data,

    // Link table
    output logic                        link_read_enable,
    output logic            [PageW-1:0] link_read_page,
    input  gld_link_entry_t             link_read_data,

    // Buffer SRAM
    output logic                buf_read_request,
    output logic [BufAddrW-1:0] buf_read_address,
    input  logic                buf_read_grant,
    input  logic [BufWordW-1:0] buf_read_data,

    // Page release
    output logic           release_valid,
    input  logic           release_ready,
    output gld_page_free_t release_page,

    // Upset report
    output logic tmr_mismatch
);

  localparam int unsigned PageQueueDepth = 4;
  localparam int unsigned PrefetchDepth = 4;
  localparam int unsigned PrefetchCountW = $clog2(PrefetchDepth + 1);
  localparam int unsigned PageQueueCountW = $clog2(PageQueueDepth + 1);

  typedef enum logic [1:0] {
    WalkIdle = 2'd0,
    WalkRead = 2'd1,
    WalkWait = 2'd2
  } gld_walk_state_e;

  typedef struct packed {
    gld_walk_state_e       state;
    logic [PageW-1:0]      page;
    logic [FragWordsW-1:0] lanes_left;
  } walk_t;

  typedef struct packed {
    logic             valid;
    logic [LaneW-1:0] last_lane;
  } inflight_t;

  typedef struct packed {
    logic           valid;
    gld_page_free_t page;
  } pending_release_t;

  // Chain walker
  walk_t walk;
  walk_t walk_next;
  logic command_accept;
  logic walk_last_page;
  gld_read_page_t walk_entry;
  logic page_push;
  logic page_in_ready;

  // Fetcher
  logic page_valid;
  gld_read_page_t page_head;
  logic page_pop;
  logic [PageQueueCountW-1:0] page_count;
  logic [WordIndexW-1:0] fetch_word;
  logic [WordIndexW-1:0] fetch_word_next;
  logic fetch_last_word;
  logic [LaneW-1:0] fetch_last_lane;
  logic fetch_room;
  logic release_room;
  inflight_t inflight;
  inflight_t inflight_next;
  pending_release_t pending_release;
  pending_release_t pending_release_next;

  // Prefetch FIFO and output
  gld_read_word_t prefetch_in;
  logic prefetch_in_ready;
  logic prefetch_valid;
  gld_read_word_t prefetch_head;
  logic prefetch_pop;
  logic [PrefetchCountW-1:0] prefetch_count;
  logic prefetch_data_in_ready;
  logic prefetch_data_valid;
  logic [PrefetchCountW-1:0] prefetch_data_count;
  logic [LaneW-1:0] out_lane;
  logic [LaneW-1:0] out_lane_next;

  // Upset flags
  logic walk_mismatch;
  logic page_queue_mismatch;
  logic fetch_word_mismatch;
  logic inflight_mismatch;
  logic release_mismatch;
  logic prefetch_mismatch;
  logic prefetch_data_mismatch;
  logic out_lane_mismatch;

  // Chain walker, two cycles a page
  assign read_cmd_ready = (walk.state == WalkIdle);
  assign command_accept = read_cmd_valid && read_cmd_ready;
  assign link_read_enable = command_accept || (walk.state == WalkRead);
  assign link_read_page = command_accept ? read_cmd.head_page : walk.page;

  assign walk_last_page = (walk.lanes_left <= FragWordsW'(PageLanes));
  assign walk_entry.page = walk.page;
  assign walk_entry.owner = link_read_data.owner;
  assign walk_entry.last_lane = walk_last_page ? PageLaneW'(walk.lanes_left - 1'b1) : '1;
  assign page_push = (walk.state == WalkWait) && page_in_ready;

  always_comb begin
    walk_next = walk;
    case (walk.state)
      WalkIdle: begin
        if (command_accept) begin
          walk_next.state = WalkWait;
          walk_next.page = read_cmd.head_page;
          walk_next.lanes_left = read_cmd.words;
        end
      end
      WalkRead: begin
        walk_next.state = WalkWait;
      end
      WalkWait: begin
        if (page_push) begin
          walk_next.lanes_left = walk.lanes_left - FragWordsW'(PageLanes);
          walk_next.page = link_read_data.next;
          walk_next.state = walk_last_page ? WalkIdle : WalkRead;
        end
      end
      default: begin
        walk_next.state = WalkIdle;
      end
    endcase
  end

  gld_tmr_reg #(
      .T(walk_t)
  ) u_tmr_walk (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (walk_next),
      .value   (walk),
      .mismatch(walk_mismatch)
  );

  gld_fifo #(
      .T           (gld_read_page_t),
      .DEPTH       (PageQueueDepth),
      .PROTECT_DATA(1'b1)
  ) u_page_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (page_push),
      .in_ready    (page_in_ready),
      .in_data     (walk_entry),
      .out_valid   (page_valid),
      .out_ready   (page_pop),
      .out_data    (page_head),
      .count       (page_count),
      .tmr_mismatch(page_queue_mismatch)
  );

  // Fetcher
  assign fetch_last_word = (fetch_word == page_head.last_lane[PageLaneW-1:LaneW]);
  assign fetch_last_lane = fetch_last_word ? page_head.last_lane[LaneW-1:0] : '1;
  assign fetch_room = (32'(prefetch_count) + 32'(inflight.valid)) < PrefetchDepth;
  assign release_room = !pending_release.valid || release_ready;
  assign buf_read_request = page_valid && fetch_room && (!fetch_last_word || release_room);
  assign buf_read_address = {page_head.page, fetch_word};
  assign page_pop = buf_read_grant && fetch_last_word;

  // Word counter
  assign fetch_word_next = fetch_last_word ? '0 : fetch_word + 1'b1;

  gld_tmr_reg #(
      .T(logic [WordIndexW-1:0])
  ) u_tmr_fetch_word (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (buf_read_grant),
      .next    (fetch_word_next),
      .value   (fetch_word),
      .mismatch(fetch_word_mismatch)
  );

  // Read in flight
  always_comb begin
    inflight_next.valid = buf_read_grant;
    inflight_next.last_lane = buf_read_grant ? fetch_last_lane : inflight.last_lane;
  end

  gld_tmr_reg #(
      .T(inflight_t)
  ) u_tmr_inflight (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (inflight_next),
      .value   (inflight),
      .mismatch(inflight_mismatch)
  );

  // Page release
  always_comb begin
    pending_release_next = pending_release;
    if (page_pop) begin
      pending_release_next.valid = 1'b1;
      pending_release_next.page  = '{page: page_head.page, owner: page_head.owner};
    end else if (release_ready) begin
      pending_release_next.valid = 1'b0;
    end
  end

  gld_tmr_reg #(
      .T(pending_release_t)
  ) u_tmr_release (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (pending_release_next),
      .value   (pending_release),
      .mismatch(release_mismatch)
  );

  assign release_valid = pending_release.valid;
  assign release_page = pending_release.page;

  // Prefetch FIFO
  assign prefetch_in.last_lane = inflight.last_lane;
  assign prefetch_in.data = buf_read_data;

  // The words are payload and sit in a FIFO of their own, so only the lane counts are
  // triplicated. Both FIFOs push and pop together.
  gld_fifo #(
      .T           (logic [LaneW-1:0]),
      .DEPTH       (PrefetchDepth),
      .PROTECT_DATA(1'b1)
  ) u_prefetch (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (inflight.valid),
      .in_ready    (prefetch_in_ready),
      .in_data     (prefetch_in.last_lane),
      .out_valid   (prefetch_valid),
      .out_ready   (prefetch_pop),
      .out_data    (prefetch_head.last_lane),
      .count       (prefetch_count),
      .tmr_mismatch(prefetch_mismatch)
  );

  gld_fifo #(
      .T    (logic [BufWordW-1:0]),
      .DEPTH(PrefetchDepth)
  ) u_prefetch_data (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (inflight.valid),
      .in_ready    (prefetch_data_in_ready),
      .in_data     (prefetch_in.data),
      .out_valid   (prefetch_data_valid),
      .out_ready   (prefetch_pop),
      .out_data    (prefetch_head.data),
      .count       (prefetch_data_count),
      .tmr_mismatch(prefetch_data_mismatch)
  );

  // Output lanes
  assign read_valid = prefetch_valid;
  assign read_data = prefetch_head.data[int'(out_lane)*UpW+:UpW];
  assign prefetch_pop = read_valid && read_ready && (out_lane == prefetch_head.last_lane);
  assign out_lane_next = prefetch_pop ? '0 : out_lane + 1'b1;

  gld_tmr_reg #(
      .T(logic [LaneW-1:0])
  ) u_tmr_out_lane (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (read_valid && read_ready),
      .next    (out_lane_next),
      .value   (out_lane),
      .mismatch(out_lane_mismatch)
  );

  assign tmr_mismatch = walk_mismatch || page_queue_mismatch || fetch_word_mismatch
      || inflight_mismatch || release_mismatch || prefetch_mismatch || prefetch_data_mismatch
      || out_lane_mismatch;

`ifndef SYNTHESIS
  // Prefetch room bound
  prefetch_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(prefetch_count) + 32'(inflight.valid) <= PrefetchDepth);

  // Page kept queued until its last word
  page_held_a :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_word != '0 |-> page_count != '0);

  // No empty command
  no_empty_command_a :
  assert property (@(posedge clk) disable iff (!rst_n) read_cmd_valid |-> read_cmd.words != '0);

  command_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_cmd_valid && !read_cmd_ready |=> read_cmd_valid && $stable(
      read_cmd
  ));

  read_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_valid && !read_ready |=> read_valid && $stable(
      read_data
  ));

  prefetch_push_a :
  assert property (@(posedge clk) disable iff (!rst_n) inflight.valid |-> prefetch_in_ready);

  // Word FIFO in step with the lane FIFO
  prefetch_lockstep_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      prefetch_data_count == prefetch_count && prefetch_data_valid == prefetch_valid
      && prefetch_data_in_ready == prefetch_in_ready);

  grant_on_request_a :
  assert property (@(posedge clk) disable iff (!rst_n) buf_read_grant |-> buf_read_request);

  release_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_valid && !release_ready |=> release_valid && $stable(
      release_page
  ));

  lane_in_word_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_valid |-> out_lane <= prefetch_head.last_lane);
`endif

endmodule
