// Fragment reader
//
// A walker follows each command's page chain through the link table, and a fetcher reads the
// full buffer words of each page and frees the page after its last one. The payload words of a
// fragment's partial last word travel with its descriptor, so that word is never read, and a page
// that holds only it is freed without a read: by the walker as it takes the command of a fragment
// of one to three words, and by the fetcher in chain order otherwise. The words pass a register stage and the decoder
// before they enter the prefetch FIFO. A link entry with a double error ends the walk, and the
// rest of the fragment's full words go out as zero words marked corrupt, so its length holds. The
// link table and the buffer port may be shared with another reader, so each request is held until
// it is granted. Freed pages wait in a release FIFO that never holds a read, so a buffer read
// waits only for a page and for room in the prefetch path. A command that the walker cannot take
// at once waits in a skid register, so the ready to the scheduler leaves a register. Control state
// is held in protected registers.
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
    output logic                read_corrupt,
    output logic                read_fetched,

    // Link table, entry and check bits
    output logic                            link_read_request,
    output logic [               PageW-1:0] link_read_page,
    input  logic                            link_read_grant,
    input  logic [LinkCheckW+LinkDataW-1:0] link_read_data,

    // Buffer SRAM
    output logic                  buf_read_request,
    output logic [  BufAddrW-1:0] buf_read_address,
    input  logic                  buf_read_grant,
    input  logic [  BufWordW-1:0] buf_read_data,
    input  logic [WordCheckW-1:0] buf_read_check,

    // Page release, and the pages of a chain given up behind a broken link
    output logic                            release_valid,
    input  logic                            release_ready,
    output gld_page_free_t                  release_page,
    output logic                            release_urgent,
    output logic                            abandon_valid,
    input  logic                            abandon_ready,
    output logic           [     ChipW-1:0] abandon_owner,
    output logic           [PageCountW-1:0] abandon_pages,

    // Error report
    output logic [         1:0] word_corrected,
    output logic [         1:0] word_uncorrectable,
    output logic                link_corrected,
    output logic                link_uncorrectable,
    output logic [   PageW-1:0] link_error_page,
    output logic [NumChips-1:0] fragment_corrupted,

    output logic idle,

    // Upset report
    output logic tmr_mismatch
);

  localparam int unsigned PageQueueDepth = 4;
  localparam int unsigned PrefetchDepth = 4;
  localparam int unsigned PrefetchCountW = $clog2(PrefetchDepth + 1);
  localparam int unsigned PageQueueCountW = $clog2(PageQueueDepth + 1);
  localparam int unsigned ReleaseDepth = 4;
  localparam int unsigned ReleaseCountW = $clog2(ReleaseDepth + 1);
  localparam int unsigned ShortDepth = 2;
  localparam int unsigned ShortCountW = $clog2(ShortDepth + 1);
  localparam int unsigned PageShift = $clog2(PageLanes);
  // Entries below which a page is freed without a read. A read may fill the two entries above.
  localparam logic [ReleaseCountW-1:0] EmptyFreeLimit = ReleaseCountW'(ReleaseDepth - 2);

  typedef enum logic [1:0] {
    WalkIdle   = 2'd0,
    WalkRead   = 2'd1,
    WalkWait   = 2'd2,
    WalkDecode = 2'd3
  } gld_walk_state_e;

  typedef struct packed {
    gld_walk_state_e       state;
    logic [PageW-1:0]      page;
    logic [FragWordsW-1:0] lanes_left;
    logic [ChipW-1:0]      owner;
    logic                  first;
    logic                  broken;
  } walk_t;

  // Freed page. The head page of a chain can be freed before its link entry is decoded, and then
  // takes its chain end from the head register.
  typedef struct packed {
    gld_page_free_t page;
    logic           head;
  } release_entry_t;

  // Head page of a chain, queued before its link entry is decoded
  typedef struct packed {
    logic open;
    logic decided;
    logic chain_end;
  } head_t;

  // Command skid register
  typedef struct packed {
    logic      valid;
    read_cmd_t command;
  } command_hold_t;

  command_hold_t command_hold;
  command_hold_t command_hold_next;
  logic command_valid;
  read_cmd_t command;
  logic command_load;

  // Chain walker
  walk_t walk;
  walk_t walk_next;
  logic command_accept;
  logic command_single;
  logic command_short;
  logic command_push;
  logic walk_step;
  logic walk_push;
  (* keep *) logic walk_last_page;
  (* keep *) logic [PageCountW-1:0] pages_behind;
  logic walk_page_empty;
  gld_read_page_t walk_entry;
  logic page_push;
  logic page_in_ready;
  logic [LinkCheckW+LinkDataW-1:0] link_word;
  gld_link_entry_t link_entry;
  logic link_single;
  logic link_double;
  logic link_checked;
  logic link_broken;
  logic [ChipW-1:0] unused_link_owner;
  head_t head;
  head_t head_next;

  // Fetcher
  logic page_valid;
  gld_read_page_t page_head;
  logic page_pop;
  logic fetch_head;
  logic [PageQueueCountW-1:0] page_count;
  logic [WordIndexW-1:0] fetch_word;
  logic [WordIndexW-1:0] fetch_word_next;
  logic fetch_last_word;
  logic fetch_room;
  logic fill_issue;
  logic empty_free;
  logic word_issue;
  gld_read_tag_t inflight;
  gld_read_tag_t inflight_next;
  gld_read_tag_t read_tag;

  // Pages of fragments with no full word, freed as their commands are taken
  gld_page_free_t short_in;
  gld_page_free_t short_page;
  logic short_in_ready;
  logic short_valid;
  logic short_move;
  logic [ShortCountW-1:0] short_count;
  logic short_mismatch;

  // Release FIFO
  release_entry_t release_in;
  logic fetch_release;
  release_entry_t release_out;
  logic release_push;
  logic release_room;
  logic release_spare;
  logic release_held;
  logic release_take;
  logic release_head_take;
  logic [ReleaseCountW-1:0] release_count;

  // Read flops and decoder
  logic [BufWordW-1:0] read_word;
  logic [WordCheckW-1:0] read_check;
  logic [1:0][HalfWordW-1:0] half_in;
  logic [1:0][HalfWordW-1:0] half_out;
  logic [1:0] half_single;
  logic [1:0] half_double;
  logic [BufWordW-1:0] decoded_word;
  logic word_checked;
  logic word_double;
  logic word_corrupt;
  logic marked;
  logic marked_next;
  logic fragment_hit;

  // Prefetch FIFO and output
  logic prefetch_corrupt;
  logic [BufWordW-1:0] prefetch_word_in;
  logic [BufWordW-1:0] prefetch_word;
  logic prefetch_in_ready;
  logic prefetch_valid;
  logic prefetch_pop;
  logic [PrefetchCountW-1:0] prefetch_count;
  logic prefetch_data_in_ready;
  logic prefetch_data_valid;
  logic [PrefetchCountW-1:0] prefetch_data_count;
  logic [LaneW-1:0] out_lane;
  logic [LaneW-1:0] out_lane_next;

  // Upset flags
  logic command_mismatch;
  logic walk_mismatch;
  logic head_mismatch;
  logic page_queue_mismatch;
  logic fetch_word_mismatch;
  logic inflight_mismatch;
  logic read_tag_mismatch;
  logic marked_mismatch;
  logic release_mismatch;
  logic prefetch_mismatch;
  logic prefetch_data_mismatch;
  logic out_lane_mismatch;

  // Command skid
  // The scheduler's command leaves its queue's register and goes straight to the walker when the
  // walker can take it. Otherwise the skid register keeps it. The ready is only the register's
  // empty flag, so the walker's state never reaches the scheduler in the same cycle.
  assign command_valid = command_hold.valid || read_cmd_valid;
  assign command = command_hold.valid ? command_hold.command : read_cmd;
  assign read_cmd_ready = !command_hold.valid;
  assign command_load = read_cmd_valid && !command_hold.valid && !command_accept;

  always_comb begin
    command_hold_next = command_hold;
    if (command_load) begin
      command_hold_next.valid   = 1'b1;
      command_hold_next.command = read_cmd;
    end else if (command_accept) begin
      command_hold_next.valid = 1'b0;
    end
  end

  gld_tmr_reg #(
      .T(command_hold_t)
  ) u_tmr_command (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (command_hold_next),
      .value   (command_hold),
      .mismatch(command_mismatch)
  );

  // Chain walker, three cycles a page. The link entry goes into a register as it leaves the
  // macro and is decoded in the next cycle, since the macro's read data arrives too late for
  // the decoder and the page queue in one cycle. We queue a command's head page as the command
  // is taken, and the head page's link entry then decides only what follows it. A chain's command
  // waits until the previous chain's head page has been freed with its chain end, so the head
  // register below always speaks of a single head page. A fragment of one to three words has no
  // page to read, so its page goes straight to the release path and the next command follows on
  // the next cycle. Every page of a longer chain is queued, also a last one with no full word,
  // because its release must follow the pages before it, but a fill page with no full word is
  // left out.
  assign command_single = command.single_page;
  assign command_short = command.no_full_word;
  assign command_push = (walk.state == WalkIdle) && command_valid
      && (command_short ? short_in_ready : page_in_ready) && (command_single || !head.open);
  assign link_read_request = (walk.state == WalkRead) && !walk.broken;
  assign link_read_page = walk.page;
  assign command_accept = command_push;

  // Payload like the buffer's read flops, whose upsets the decoder corrects
  always_ff @(posedge clk) begin
    if (walk.state == WalkWait) begin
      link_word <= link_read_data;
    end
  end

  gld_secded_dec #(
      .DataW(LinkDataW)
  ) u_link_decoder (
      .data        (link_word[LinkDataW-1:0]),
      .check       (link_word[LinkCheckW+LinkDataW-1:LinkDataW]),
      .data_out    (link_entry),
      .single_error(link_single),
      .double_error(link_double)
  );

  // The owner comes with the command, so the entry's copy is only covered by the code
  assign unused_link_owner = link_entry.owner;

  // Only an entry whose chain goes on is decoded, since a last page's entry is never needed
  assign walk_last_page = (walk.lanes_left <= FragWordsW'(PageLanes));
  assign link_checked = (walk.state == WalkDecode) && !walk.broken && !walk_last_page;
  assign link_broken = link_checked && link_double;
  // The pages behind a broken link are given up as the walk stops, one chain at a time. The
  // head page is queued already, so its decode waits for no room in the page queue.
  assign walk_page_empty = walk_last_page && (walk.lanes_left < FragWordsW'(LanesPerWord));
  assign walk_push = !walk.first && !(walk.broken && walk_page_empty);
  assign walk_step = (walk.state == WalkDecode) && (!walk_push || page_in_ready)
      && (!link_broken || abandon_ready);
  assign page_push = (command_push && !command_short) || (walk_step && walk_push);
  assign abandon_valid = (walk.state == WalkDecode) && (!walk_push || page_in_ready) && link_broken;
  assign abandon_owner = walk.owner;
  // Both are kept nets, so their carry chains run from the walk register and not behind the
  // abandon port's round robin
  assign pages_behind = PageCountW'((walk.lanes_left - 1'b1) >> PageShift);
  assign abandon_pages = pages_behind;

  // Page to queue, a whole page unless it is the fragment's last. A command's head page comes
  // with its shape worked out, which keeps arithmetic off the path from the scheduler's queue.
  always_comb begin
    if (walk.state == WalkIdle) begin
      walk_entry.last_word = command_single ? command.head_last_word : '1;
      walk_entry.empty = command_short;
      walk_entry.page = command.head_page;
      walk_entry.owner = command.chip;
      walk_entry.fill = 1'b0;
      walk_entry.fragment_start = 1'b1;
      walk_entry.chain_end = command_single;
    end else begin
      walk_entry.last_word = walk_last_page ? WordIndexW'((walk.lanes_left >> LaneW) - 1'b1) : '1;
      walk_entry.empty = walk_page_empty;
      walk_entry.page = walk.page;
      walk_entry.owner = walk.owner;
      walk_entry.fill = walk.broken;
      walk_entry.fragment_start = 1'b0;
      walk_entry.chain_end = !walk.broken && (walk_last_page || link_broken);
    end
  end

  always_comb begin
    walk_next = walk;
    case (walk.state)
      WalkIdle: begin
        if (command_accept && !command_single) begin
          walk_next.state = WalkRead;
          walk_next.page = command.head_page;
          walk_next.lanes_left = command.words;
          walk_next.owner = command.chip;
          walk_next.first = 1'b1;
          walk_next.broken = 1'b0;
        end
      end
      WalkRead: begin
        if (walk.broken || link_read_grant) begin
          walk_next.state = WalkWait;
        end
      end
      WalkWait: begin
        walk_next.state = WalkDecode;
      end
      WalkDecode: begin
        if (walk_step) begin
          walk_next.lanes_left = walk.lanes_left - FragWordsW'(PageLanes);
          walk_next.page = link_entry.next;
          walk_next.state = walk_last_page ? WalkIdle : WalkRead;
          walk_next.first = 1'b0;
          walk_next.broken = walk.broken || link_broken;
        end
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

  assign link_corrected = walk_step && link_checked && link_single;
  assign link_uncorrectable = walk_step && link_broken;

  // Head page's chain end, set when its link entry is decoded. The fetcher may finish the page
  // before that, and then the page's release waits in the FIFO and the register stays open until
  // the release leaves with the decided end. A broken head entry is decided only once its abandon
  // has been taken, so the allocator never sees the chain end before the pages given up.
  always_comb begin
    head_next = head;
    if (command_accept && !command_single) begin
      head_next = '{open: 1'b1, decided: 1'b0, chain_end: 1'b0};
    end else if (walk_step && walk.first) begin
      head_next.decided   = 1'b1;
      head_next.chain_end = link_broken;
    end else if ((page_pop && fetch_head && head.decided) || release_head_take) begin
      head_next.open = 1'b0;
    end
  end

  gld_tmr_reg #(
      .T(head_t)
  ) u_tmr_head (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (head_next),
      .value   (head),
      .mismatch(head_mismatch)
  );
  assign link_error_page = walk.page;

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

  // Fetcher, one word a cycle for fill pages and one cycle for an empty page. It reads only from
  // the page queue's head, never from a command in the cycle it is taken, since that path missed
  // the clock.
  assign fetch_last_word = (fetch_word == page_head.last_word);
  assign fetch_room = (32'(prefetch_count) + 32'(inflight.valid) + 32'(read_tag.valid))
      < PrefetchDepth;

  // The request rests on this reader's registers alone, and never on the release FIFO, which
  // always has room for the page of a read (see below). An empty page waits for a lower fill.
  assign fetch_head = page_head.fragment_start && !page_head.chain_end;
  assign buf_read_request = page_valid && !page_head.empty && !page_head.fill && fetch_room;
  assign buf_read_address = {page_head.page, fetch_word};
  assign fill_issue = page_valid && page_head.fill && fetch_room;
  assign empty_free = page_valid && page_head.empty && release_spare;
  assign word_issue = buf_read_grant || fill_issue;
  assign page_pop = (word_issue && fetch_last_word) || empty_free;

  // Word counter
  assign fetch_word_next = fetch_last_word ? '0 : fetch_word + 1'b1;

  gld_tmr_reg #(
      .T(logic [WordIndexW-1:0])
  ) u_tmr_fetch_word (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (word_issue),
      .next    (fetch_word_next),
      .value   (fetch_word),
      .mismatch(fetch_word_mismatch)
  );

  // Word in the SRAM, then in the read flops
  always_comb begin
    inflight_next.valid = word_issue;
    inflight_next.owner = page_head.owner;
    inflight_next.fill = page_head.fill;
    inflight_next.fragment_start = page_head.fragment_start && (fetch_word == '0);
  end

  gld_tmr_reg #(
      .T(gld_read_tag_t)
  ) u_tmr_inflight (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (inflight_next),
      .value   (inflight),
      .mismatch(inflight_mismatch)
  );

  gld_tmr_reg #(
      .T(gld_read_tag_t)
  ) u_tmr_read_tag (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (inflight),
      .value   (read_tag),
      .mismatch(read_tag_mismatch)
  );

  // A buffer word was read on the last edge, for the scheduler's start of an event
  assign read_fetched = inflight.valid;

  // The macros' read data goes straight into these payload flops, with no logic in between
  always_ff @(posedge clk) begin
    if (inflight.valid && !inflight.fill) begin
      read_word  <= buf_read_data;
      read_check <= buf_read_check;
    end
  end

  // Page release
  // A head page freed before its decode goes in marked and is offered once the decode is in. The
  // allocator takes one release a cycle, and the buffer takes first from a reader that is above
  // the empty-page limit. An empty page goes in only below that limit, so only reads fill the
  // FIFOs past it, and one read is granted a cycle. The two FIFOs together therefore never hold
  // more than one entry above the limit, and a read always finds room.
  assign release_spare  = (release_count < EmptyFreeLimit);
  assign release_urgent = (release_count > EmptyFreeLimit);

  // A short fragment's page waits here for a cycle in which the fetcher frees none, and not behind
  // a head page that waits for its decode. It may pass pages of earlier chains, which are still
  // stored until their own last page is freed.
  assign short_in.page  = command.head_page;
  assign short_in.owner = command.chip;
  assign short_in.last  = 1'b1;

  gld_fifo #(
      .T           (gld_page_free_t),
      .DEPTH       (ShortDepth),
      .PROTECT_DATA(1'b1)
  ) u_short (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (command_push && command_short),
      .in_ready    (short_in_ready),
      .in_data     (short_in),
      .out_valid   (short_valid),
      .out_ready   (short_move),
      .out_data    (short_page),
      .count       (short_count),
      .tmr_mismatch(short_mismatch)
  );

  assign fetch_release = page_pop && !page_head.fill;
  assign short_move = short_valid && !fetch_release && release_spare
      && !(release_held && release_out.head);
  assign release_push = fetch_release || short_move;

  always_comb begin
    release_in.page = short_page;
    release_in.head = 1'b0;
    if (fetch_release) begin
      release_in.page.page = page_head.page;
      release_in.page.owner = page_head.owner;
      release_in.page.last = page_head.chain_end || (fetch_head && head.decided && head.chain_end);
      release_in.head = fetch_head && !head.decided;
    end
  end

  gld_fifo #(
      .T           (release_entry_t),
      .DEPTH       (ReleaseDepth),
      .PROTECT_DATA(1'b1)
  ) u_release (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (release_push),
      .in_ready    (release_room),
      .in_data     (release_in),
      .out_valid   (release_held),
      .out_ready   (release_take),
      .out_data    (release_out),
      .count       (release_count),
      .tmr_mismatch(release_mismatch)
  );

  assign release_valid = release_held && (!release_out.head || head.decided);
  assign release_page.page = release_out.page.page;
  assign release_page.owner = release_out.page.owner;
  assign release_page.last = release_out.page.last || (release_out.head && head.chain_end);
  assign release_take = release_valid && release_ready;
  assign release_head_take = release_take && release_out.head;

  // Decoder, codeword 0 over the even bits and codeword 1 over the odd bits
  always_comb begin
    for (int unsigned i = 0; i < HalfWordW; i++) begin
      half_in[0][i] = read_word[2*i];
      half_in[1][i] = read_word[2*i+1];
      decoded_word[2*i] = half_out[0][i];
      decoded_word[2*i+1] = half_out[1][i];
    end
  end

  for (genvar half = 0; half < 2; half++) begin : gen_decoder
    gld_secded_dec #(
        .DataW(HalfWordW)
    ) u_decoder (
        .data        (half_in[half]),
        .check       (read_check[half*HalfCheckW+:HalfCheckW]),
        .data_out    (half_out[half]),
        .single_error(half_single[half]),
        .double_error(half_double[half])
    );
  end

  assign word_checked = read_tag.valid && !read_tag.fill;
  assign word_double = word_checked && (half_double != '0);
  assign word_corrupt = word_double || (read_tag.valid && read_tag.fill);
  assign word_corrected = 2'(word_checked && half_single[0]) + 2'(word_checked && half_single[1]);
  assign word_uncorrectable = 2'(word_checked && half_double[0])
      + 2'(word_checked && half_double[1]);

  // One count per corrupted fragment, in word order
  assign fragment_hit = word_corrupt && (read_tag.fragment_start || !marked);
  assign marked_next = read_tag.valid ? (word_corrupt || (marked && !read_tag.fragment_start))
      : marked;

  gld_tmr_reg #(
      .T(logic)
  ) u_tmr_marked (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (marked_next),
      .value   (marked),
      .mismatch(marked_mismatch)
  );

  always_comb begin
    fragment_corrupted = '0;
    fragment_corrupted[read_tag.owner] = fragment_hit;
  end

  // Prefetch FIFO
  assign prefetch_word_in = read_tag.fill ? '0 : decoded_word;

  // The words are payload and sit in a FIFO of their own, so only the corrupt marks are
  // triplicated. Both FIFOs push and pop together.
  gld_fifo #(
      .T           (logic),
      .DEPTH       (PrefetchDepth),
      .PROTECT_DATA(1'b1)
  ) u_prefetch (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (read_tag.valid),
      .in_ready    (prefetch_in_ready),
      .in_data     (word_corrupt),
      .out_valid   (prefetch_valid),
      .out_ready   (prefetch_pop),
      .out_data    (prefetch_corrupt),
      .count       (prefetch_count),
      .tmr_mismatch(prefetch_mismatch)
  );

  gld_fifo #(
      .T    (logic [BufWordW-1:0]),
      .DEPTH(PrefetchDepth)
  ) u_prefetch_data (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (read_tag.valid),
      .in_ready    (prefetch_data_in_ready),
      .in_data     (prefetch_word_in),
      .out_valid   (prefetch_data_valid),
      .out_ready   (prefetch_pop),
      .out_data    (prefetch_word),
      .count       (prefetch_data_count),
      .tmr_mismatch(prefetch_data_mismatch)
  );

  // Output lanes, all four of every word
  assign read_valid = prefetch_valid;
  assign read_data = prefetch_word[int'(out_lane)*UpW+:UpW];
  assign read_corrupt = prefetch_corrupt;
  assign prefetch_pop = read_valid && read_ready && (out_lane == '1);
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

  assign idle = (walk.state == WalkIdle) && !head.open && (page_count == '0) && !inflight.valid
      && !read_tag.valid && (prefetch_count == '0) && (release_count == '0) && (short_count == '0);

  assign tmr_mismatch = command_mismatch || walk_mismatch || head_mismatch || page_queue_mismatch
      || fetch_word_mismatch || inflight_mismatch || read_tag_mismatch || marked_mismatch
      || release_mismatch || short_mismatch || prefetch_mismatch || prefetch_data_mismatch
      || out_lane_mismatch;

`ifndef SYNTHESIS
  // The head page's shape agrees with the command's length
  command_shape_a :
  assert property (@(posedge clk) disable iff (!rst_n) read_cmd_valid |-> read_cmd == read_command(
      read_cmd.head_page, read_cmd.words, read_cmd.chip
  ));

  // Prefetch room bound
  prefetch_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(prefetch_count) + 32'(inflight.valid) + 32'(read_tag.valid) <= PrefetchDepth);

  // Page kept queued until its last word
  page_held_a :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_word != '0 |-> page_count != '0);

  // The head page is freed while the head register speaks of it
  head_release_a :
  assert property (@(posedge clk) disable iff (!rst_n) page_pop && fetch_head |-> head.open);

  // A marked head page leaves the FIFO before anything is pushed behind it
  head_entry_last_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_held && release_out.head |-> release_count == ReleaseCountW'(1) && !release_push);

  // The FIFO has room for every page freed, and a read never fills it
  release_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) release_push |-> release_room);

  release_read_room_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_count <= EmptyFreeLimit + ReleaseCountW'(1));

  // A word at the page queue's head with room in the prefetch path is always asked for
  request_ready_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      page_valid && !page_head.empty && !page_head.fill && fetch_room |-> buf_read_request);

  // Only the last page of a longer chain can be empty
  empty_last_a :
  assert property (@(posedge clk) disable iff (!rst_n) page_valid && page_head.empty |->
      page_head.chain_end && !page_head.fragment_start);

  // A fill page always has a word to send
  fill_not_empty_a :
  assert property (@(posedge clk) disable iff (!rst_n) page_valid && page_head.fill |->
      !page_head.empty);

  // One chain's head page at a time
  head_single_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      command_accept && !command_single |-> !head.open);

  // The head decode never waits on the fetcher, and the walker leaves the head's chain only
  // after deciding its end
  head_decided_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk.state == WalkRead && !walk.first && head.open |-> head.decided);

  // No empty command
  no_empty_command_a :
  assert property (@(posedge clk) disable iff (!rst_n) read_cmd_valid |-> read_cmd.words != '0);

  command_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_cmd_valid && !read_cmd_ready |=> read_cmd_valid && $stable(
      read_cmd
  ));

  // A held command stays until the walker takes it
  command_kept_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      command_hold.valid && !command_accept |=> command_hold.valid && $stable(
      command_hold.command
  ));

  read_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_valid && !read_ready |=> read_valid && $stable(
      read_data
  ) && $stable(
      read_corrupt
  ));

  prefetch_push_a :
  assert property (@(posedge clk) disable iff (!rst_n) read_tag.valid |-> prefetch_in_ready);

  // Word FIFO in step with the lane FIFO
  prefetch_lockstep_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      prefetch_data_count == prefetch_count && prefetch_data_valid == prefetch_valid
      && prefetch_data_in_ready == prefetch_in_ready);

  grant_on_request_a :
  assert property (@(posedge clk) disable iff (!rst_n) buf_read_grant |-> buf_read_request);

  link_grant_on_request_a :
  assert property (@(posedge clk) disable iff (!rst_n) link_read_grant |-> link_read_request);

  link_request_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_read_request && !link_read_grant |=> link_read_request && $stable(
      link_read_page
  ));

  abandon_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      abandon_valid && !abandon_ready |=> abandon_valid && $stable(
      {abandon_owner, abandon_pages}
  ));

  release_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_valid && !release_ready |=> release_valid && $stable(
      release_page
  ));

  // Decodes only of words written for this read
  decode_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) word_checked |-> !$isunknown(
      {half_single, half_double}
  ));

  link_decode_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) link_checked |-> !$isunknown(
      {link_single, link_double}
  ));
`endif

endmodule
