// Fragment reader
//
// A walker follows each command's page chain through the link table, and a fetcher reads the
// pages' words and frees each page after its last word. Commands queue behind each other to keep
// the next fragment's words back to back.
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
    output gld_page_free_t release_page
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

  // Chain walker
  gld_walk_state_e walk_state;
  logic [PageW-1:0] walk_page;
  logic [FragWordsW-1:0] walk_lanes_left;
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
  logic fetch_last_word;
  logic [LaneW-1:0] fetch_last_lane;
  logic fetch_room;
  logic release_room;
  logic read_inflight;
  logic [LaneW-1:0] inflight_last_lane;
  logic release_pending;
  gld_page_free_t release_pending_page;

  // Prefetch FIFO and output
  gld_read_word_t prefetch_in;
  logic prefetch_in_ready;
  logic prefetch_valid;
  gld_read_word_t prefetch_head;
  logic prefetch_pop;
  logic [PrefetchCountW-1:0] prefetch_count;
  logic [LaneW-1:0] out_lane;

  // Chain walker, two cycles a page
  assign read_cmd_ready = (walk_state == WalkIdle);
  assign command_accept = read_cmd_valid && read_cmd_ready;
  assign link_read_enable = command_accept || (walk_state == WalkRead);
  assign link_read_page = command_accept ? read_cmd.head_page : walk_page;

  assign walk_last_page = (walk_lanes_left <= FragWordsW'(PageLanes));
  assign walk_entry.page = walk_page;
  assign walk_entry.owner = link_read_data.owner;
  assign walk_entry.last_lane = walk_last_page ? PageLaneW'(walk_lanes_left - 1'b1) : '1;
  assign page_push = (walk_state == WalkWait) && page_in_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_state <= WalkIdle;
      walk_page <= '0;
      walk_lanes_left <= '0;
    end else begin
      case (walk_state)
        WalkIdle: begin
          if (command_accept) begin
            walk_state <= WalkWait;
            walk_page <= read_cmd.head_page;
            walk_lanes_left <= read_cmd.words;
          end
        end
        WalkRead: begin
          walk_state <= WalkWait;
        end
        WalkWait: begin
          if (page_push) begin
            walk_lanes_left <= walk_lanes_left - FragWordsW'(PageLanes);
            walk_page <= link_read_data.next;
            walk_state <= walk_last_page ? WalkIdle : WalkRead;
          end
        end
        default: begin
          walk_state <= WalkIdle;
        end
      endcase
    end
  end

  gld_fifo #(
      .T    (gld_read_page_t),
      .DEPTH(PageQueueDepth)
  ) u_page_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (page_push),
      .in_ready (page_in_ready),
      .in_data  (walk_entry),
      .out_valid(page_valid),
      .out_ready(page_pop),
      .out_data (page_head),
      .count    (page_count)
  );

  // Fetcher
  assign fetch_last_word = (fetch_word == page_head.last_lane[PageLaneW-1:LaneW]);
  assign fetch_last_lane = fetch_last_word ? page_head.last_lane[LaneW-1:0] : '1;
  assign fetch_room = (32'(prefetch_count) + 32'(read_inflight)) < PrefetchDepth;
  assign release_room = !release_pending || release_ready;
  assign buf_read_request = page_valid && fetch_room && (!fetch_last_word || release_room);
  assign buf_read_address = {page_head.page, fetch_word};
  assign page_pop = buf_read_grant && fetch_last_word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_word <= '0;
      read_inflight <= 1'b0;
      inflight_last_lane <= '0;
      release_pending <= 1'b0;
      release_pending_page <= '0;
    end else begin
      read_inflight <= buf_read_grant;
      if (buf_read_grant) begin
        inflight_last_lane <= fetch_last_lane;
        fetch_word <= fetch_last_word ? '0 : fetch_word + 1'b1;
      end
      if (page_pop) begin
        release_pending <= 1'b1;
        release_pending_page <= '{page: page_head.page, owner: page_head.owner, charged: 1'b1};
      end else if (release_ready) begin
        release_pending <= 1'b0;
      end
    end
  end

  assign release_valid = release_pending;
  assign release_page = release_pending_page;

  // Prefetch FIFO
  assign prefetch_in.last_lane = inflight_last_lane;
  assign prefetch_in.data = buf_read_data;

  gld_fifo #(
      .T    (gld_read_word_t),
      .DEPTH(PrefetchDepth)
  ) u_prefetch (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_inflight),
      .in_ready (prefetch_in_ready),
      .in_data  (prefetch_in),
      .out_valid(prefetch_valid),
      .out_ready(prefetch_pop),
      .out_data (prefetch_head),
      .count    (prefetch_count)
  );

  // Output lanes
  assign read_valid = prefetch_valid;
  assign read_data = prefetch_head.data[int'(out_lane)*UpW+:UpW];
  assign prefetch_pop = read_valid && read_ready && (out_lane == prefetch_head.last_lane);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_lane <= '0;
    end else if (read_valid && read_ready) begin
      out_lane <= prefetch_pop ? '0 : out_lane + 1'b1;
    end
  end

`ifndef SYNTHESIS
  // Prefetch room bound
  prefetch_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(prefetch_count) + 32'(read_inflight) <= PrefetchDepth);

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
  assert property (@(posedge clk) disable iff (!rst_n) read_inflight |-> prefetch_in_ready);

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
