// Fragment buffer unit test against the testbench's own packing, table and two schedulers
module tb_gld_frag_buffer;

  import gld_pkg::*;
  import gld_buf_pkg::HalfWordW;
  import gld_buf_pkg::HalfCheckW;
  import gld_buf_pkg::WordCheckW;

  localparam int unsigned Chips = NumChips;
  localparam int unsigned Readers = NumUplinks;
  localparam int unsigned PageLanes = 16;
  localparam int unsigned FirstWordLatency = 6;
  localparam int unsigned NoZeroFill = 1 << 30;

  // Truncation bounds of the specification: a lone closing writer with the buffer port full,
  // built up as the specification derives it, and one that is granted every write it asks for,
  // to the buffer and to the link table
  localparam int unsigned FrameSlots = 8;
  localparam int unsigned HeldWords = 3;
  localparam int unsigned FirstOwnSlot = 6;
  localparam int unsigned DoneStages = 2;
  localparam int unsigned TruncateBound = FirstOwnSlot + (HeldWords - 1) * FrameSlots + DoneStages;
  localparam int unsigned GrantedBound = 5;

  // Descriptor word: the codeword, data bits first, then three copies of the chain flag. It
  // fills four 256 x 32 slices and one 256 x 16 slice.
  localparam int unsigned Lanes = BufWordW / UpW;
  localparam int unsigned DescDataW = $bits(gld_desc_t);
  localparam int unsigned DescCodeW = DescDataW + secded_check_w(DescDataW);
  localparam int unsigned DescStoredW = DescCodeW + 3;
  localparam int unsigned DescSliceW = 32;
  localparam int unsigned DescSlices = 4;

  // SRAM model arrays, for flips by the testbench
`define GLD_DATA_SLICE(s) u_dut.u_storage.gen_2048x128.gen_slice[s].u_macro.u_core.storage
`define GLD_CHECK_ARRAY u_dut.u_check.gen_2048x16.u_macro.u_core.storage
`define GLD_LINK_ARRAY u_dut.u_link_table.gen_512x16.u_macro.u_core.storage
`define GLD_FREE_ARRAY u_dut.u_page_alloc.u_returned_pages.gen_512x16.u_macro.u_core.storage
`define GLD_DESC_SLICE(s) u_dut.u_desc_store.u_descriptors.gen_256xwide.gen_slice[s].u_macro.u_core.storage
`define GLD_DESC_MODEL u_dut.u_desc_store.u_descriptors.gen_256xwide.gen_slice[0].u_macro.u_core
`define GLD_DESC_NARROW u_dut.u_desc_store.u_descriptors.gen_256xwide.gen_narrow.u_macro.u_core.storage
`define GLD_LINK_MODEL u_dut.u_link_table.gen_512x16.u_macro.u_core
`define GLD_FREE_MODEL u_dut.u_page_alloc.u_returned_pages.gen_512x16.u_macro.u_core

  typedef enum int {
    CloseOpen     = 0,
    CloseTrailer  = 1,
    CloseTruncate = 2,
    CloseHeader   = 3
  } close_kind_e;

  class Frag;
    int id;
    int chip;
    int entry;
    logic [RecordMaxW-1:0] bits[$];
    int len[$];
    bit trailer_truncated;
    bit trailer_crc;
    bit drop_trailer;
    bit truncate_plan;
    int truncate_delay;
    longint header_cycle;
    longint open_cycle;
    longint order_cycle;
    longint read_from;
    longint close_cycle;
    close_kind_e close_kind;
    int accepted;
    int accepted_bits;
    int predicted;
    bit cut;
    int room;
    int pages_taken;
    int kept;
    // Words of the fragment, and from its read command on the payload words the reader still
    // owes, which are those of its full buffer words
    int words;
    int reader_lanes;
    bit freed;
    // Pages the reader frees, all of the chain unless a broken link gives the rest up
    int freed_pages;
    int head;
    int pages;
    bit sync;
    bit done_seen;
    bit reset_cut;
    int reset_limit;
    bit desc_checked;
    bit desc_truncated;
    // Errors put into its storage and what they must do
    int total_words;
    bit ecc_touched;
    bit desc_double;
    gld_desc_t true_desc;
    int zero_from = NoZeroFill;
    logic [UpW-1:0] lane_xor[int];
    bit corrupt_lane[int];
    // Buffer words stored, and those of them that took an inject request or passed one by
    int stored_words;
    int inject_taken_word[$];
    int inject_passed_word[$];
    bit inject_corrupted;
  endclass

  // Clock, reset, watchdog
  logic   clk = 1'b0;
  logic   rst_n;
  longint cycle = 0;
  longint max_cycles = 400000;

  always #6.25ns clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= max_cycles) begin
      $fatal(1, "WATCHDOG: no finish after %0d cycles", max_cycles);
    end
  end

  // DUT ports
  gld_cfg_t cfg;
  logic [Chips-1:0] chip_reset;
  logic [Chips-1:0] token_valid;
  logic [Chips-1:0] token_ready;
  gld_token_t [Chips-1:0] token;
  logic [Chips-1:0] writer_active;
  logic [Chips-1:0][EntryW-1:0] writer_entry;
  logic [Chips-1:0] writer_truncate;
  logic done_valid;
  gld_done_t done;
  logic desc_req_valid;
  gld_desc_req_t desc_req;
  logic desc_rsp_valid;
  gld_desc_t desc_rsp;
  logic [Readers-1:0] read_cmd_valid;
  logic [Readers-1:0] read_cmd_ready;
  gld_read_cmd_t [Readers-1:0] read_cmd;
  logic [Readers-1:0] read_valid;
  logic [Readers-1:0] read_ready;
  logic [Readers-1:0][UpW-1:0] read_data;
  logic [Readers-1:0] read_corrupt;
  logic desc_rsp_corrupt;
  logic [PageCountW-1:0] used_pages;
  gld_chip_counts_t [Chips-1:0] counts;
  gld_chip_counts_t [Chips-1:0] second_reader_counts;
  gld_chip_counts_t [Chips-1:0] descriptor_counts;
  gld_ecc_inject_t ecc_inject;
  logic ecc_inject_written;
  logic ecc_inject_taken;
  logic reclaim;
  gld_ecc_report_t ecc_report;

  initial begin
    ecc_inject = '0;
    ecc_inject_written = 1'b0;
    reclaim = 1'b0;
  end

  // Writer intake behind each token skid buffer, where the writer takes its tokens. A token is
  // pending while the driver offers it or a skid buffer holds it.
  wire [Chips-1:0] intake_valid;
  wire [Chips-1:0] intake_taken;
  wire [Chips-1:0] token_pending = token_valid | intake_valid;
  gld_token_t intake_token[Chips];

  for (genvar c = 0; c < Chips; c++) begin : gen_intake
    assign intake_valid[c] = u_dut.gen_writer[c].u_writer.intake_valid;
    assign intake_taken[c] = u_dut.gen_writer[c].u_writer.token_taken;

    always_comb begin
      intake_token[c] = '0;
      intake_token[c].kind = u_dut.gen_writer[c].u_writer.intake_control.kind;
      intake_token[c].entry = u_dut.gen_writer[c].u_writer.intake_control.entry;
      intake_token[c].crc_error = u_dut.gen_writer[c].u_writer.intake_control.crc_error;
      intake_token[c].truncated = u_dut.gen_writer[c].u_writer.intake_control.truncated;
      intake_token[c].region = u_dut.gen_writer[c].u_writer.intake_region;
    end
  end

  // Reader state: a word to read at the page queue's head with room in the prefetch path, and the
  // walker still on a chain while the page queue is empty
  wire [Readers-1:0] reader_wants;
  wire [Readers-1:0] reader_last_word;
  wire [Readers-1:0] reader_walker_behind;
  wire [Readers-1:0] reader_head_link_wait;
  wire [Readers-1:0] reader_room;
  wire [Readers-1:0] reader_head_undecided;
  wire [Readers-1:0] reader_empty_wait;
  wire [Readers-1:0] reader_empty_free;
  wire [Readers-1:0] reader_short_move;
  int reader_release_count[Readers];

  for (genvar u = 0; u < Readers; u++) begin : gen_reader_probe
    assign reader_room[u] = u_dut.gen_reader[u].u_reader.fetch_room;
    assign reader_head_undecided[u] = u_dut.gen_reader[u].u_reader.fetch_head
        && !u_dut.gen_reader[u].u_reader.head.decided;
    assign reader_wants[u] = u_dut.gen_reader[u].u_reader.page_valid
        && !u_dut.gen_reader[u].u_reader.page_head.fill
        && !u_dut.gen_reader[u].u_reader.page_head.empty && reader_room[u];
    assign reader_empty_wait[u] = ((u_dut.gen_reader[u].u_reader.page_valid
        && u_dut.gen_reader[u].u_reader.page_head.empty) || u_dut.gen_reader[u].u_reader.short_valid)
        && !u_dut.gen_reader[u].u_reader.release_spare;
    assign reader_release_count[u] = int'(u_dut.gen_reader[u].u_reader.release_count);
    assign reader_empty_free[u] = u_dut.gen_reader[u].u_reader.empty_free;
    assign reader_short_move[u] = u_dut.gen_reader[u].u_reader.short_move;
    assign reader_last_word[u] = u_dut.gen_reader[u].u_reader.fetch_last_word;
    assign reader_walker_behind[u] = !u_dut.gen_reader[u].u_reader.page_valid && reader_room[u]
        && (u_dut.gen_reader[u].u_reader.walk.state != 2'd0);
    assign reader_head_link_wait[u] = u_dut.link_read_request[u] && !u_dut.link_read_grant[u]
        && u_dut.gen_reader[u].u_reader.walk.first;
  end

  gld_frag_buffer #(
      .token_t   (gld_token_t),
      .done_t    (gld_done_t),
      .desc_t    (gld_desc_t),
      .desc_req_t(gld_desc_req_t),
      .read_cmd_t(gld_read_cmd_t),
      .cfg_t     (gld_cfg_t),
      .counts_t  (gld_chip_counts_t)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_now        (cfg),
      .chip_reset     (chip_reset),
      .token_valid    (token_valid),
      .token_ready    (token_ready),
      .token          (token),
      .writer_active  (writer_active),
      .writer_entry   (writer_entry),
      .writer_truncate(writer_truncate),
      .done_valid     (done_valid),
      .done           (done),
      .desc_req_valid (desc_req_valid),
      .desc_req       (desc_req),
      .desc_rsp_valid (desc_rsp_valid),
      .desc_rsp       (desc_rsp),
      .desc_rsp_corrupt(desc_rsp_corrupt),
      .read_cmd_valid (read_cmd_valid),
      .read_cmd_ready (read_cmd_ready),
      .read_cmd       (read_cmd),
      .read_valid     (read_valid),
      .read_ready     (read_ready),
      .read_data      (read_data),
      .read_corrupt   (read_corrupt),
      .used_pages     (used_pages),
      .counts         (counts),
      .second_reader_counts(second_reader_counts),
      .descriptor_counts(descriptor_counts),
      .ecc_inject     (ecc_inject),
      .ecc_inject_written(ecc_inject_written),
      .ecc_inject_taken(ecc_inject_taken),
      .reclaim        (reclaim),
      .ecc_report     (ecc_report)
  );

  // Test settings
  string mode;
  int frags_per_chip;
  int max_records;
  int min_records;
  int zero_percent;
  int truncate_percent;
  int drop_trailer_percent;
  int reset_period;
  int read_ready_percent;
  int second_ready_percent;
  int fast_desc_percent;
  int gap_max;
  int sync_percent;
  int live_limit;
  bit exact_prediction;
  bit hold_reads;
  bit [Chips-1:0] chip_enabled;
  bit stop_traffic;
  bit driver_flush;
  longint midreset_cycle;
  int first_edge_headers;
  int errors = 0;

  // Scoreboard state
  Frag open_frag[Chips];
  Frag sent_frags[Chips][$];
  Frag wait_done[Chips][$];
  Frag done_pool[$];
  Frag read_pool[$];
  Frag reading[$];
  Frag desc_inflight[$];
  longint desc_due[$];
  logic [UpW-1:0] expected_words[Readers][$];
  Frag expected_owner[Readers][$];
  Frag awaiting_free[Readers][$];
  int chain_releases[Readers];
  int chain_first[Readers];
  longint short_frees[Readers];
  longint empty_chain_ends[Readers];
  longint expected_since[Readers][$];
  longint read_bubbles[Readers];
  longint read_cycles[Readers];
  longint first_word_from[Readers];
  int max_first_word_latency[Readers];
  longint reader_words[Readers];
  longint reader_frags[Readers];
  longint reader_flipped[Readers];
  bit slot_busy[Entries][Chips];
  int live_frags[Chips];
  int next_id = 0;
  bit count_pending[Chips];
  longint credit[Chips];
  int chip_pages[Chips];
  longint page_returned[Pages];

  // Totals
  longint records_taken[Chips];
  longint records_kept[Chips];
  longint expected_fragment_truncated[Chips];
  longint seen_regions_truncated[Chips];
  longint seen_fragment_truncated[Chips];
  longint sender_marked[Chips];
  longint truncated_descs[Chips];
  longint frags_done = 0;
  longint words_checked = 0;
  longint truncate_closes = 0;
  longint reset_cut_frags = 0;
  longint header_closes = 0;
  longint cut_frags = 0;
  longint zero_word_frags = 0;
  longint tails_checked = 0;
  longint multi_trailer_cycles = 0;
  longint four_trailer_cycles = 0;
  longint fast_desc_reads = 0;
  int max_truncate_latency = 0;
  int max_truncate_alone = 0;
  int max_truncate_granted = 0;
  int done_wait[Chips];
  bit write_refused[Chips];
  int last_truncate_latency[Chips];

  // Error correction: what the flips must give, and what the buffer reported
  typedef enum int {
    ArrayDescriptor = 0,
    ArrayLink       = 1,
    ArrayFifo       = 2
  } fatal_array_e;

  typedef struct {
    int array;
    int address;
    longint read_edge;
  } fatal_t;

  // Edges from the macro read of a flipped descriptor or FIFO entry to the report of its double
  // error, as the unit gives them. A reader can take the link entry of a new chain while it still
  // sends the chain before and decodes it later, so a link entry has no fixed distance.
  localparam int DescReportEdges = 3;
  localparam int FifoReportEdges = 2;

  // Edges with a descriptor reported and more codewords counted than the errors due there
  typedef struct {
    longint cycle;
    int spare;
    bit fifo;
  } beaten_t;

  bit inject_enabled;
  int inject_stop_percent;
  longint expected_corrected = 0;
  longint expected_uncorrectable = 0;
  longint expected_corrupted[Chips];
  longint expected_lost = 0;
  longint expected_rebuilds = 0;
  fatal_t expected_fatal[$];
  beaten_t link_beaten[$];
  longint fatal_reports[3];
  longint fatal_meetings[4];
  longint seen_corrected = 0;
  longint seen_uncorrectable = 0;
  longint seen_corrupted[Chips];
  longint seen_lost = 0;
  longint seen_rebuilds = 0;
  longint corrupt_words_checked = 0;
  int stranded_pages = 0;
  int guarantee_override;
  longint at_risk_cycles = 0;
  int injections[10];
  logic [PageCountW-1:0] last_lost = '0;
  logic last_draining = 1'b0;

  // Random inject requests through the register model, and what their takes left in the buffer
  bit inject_random = 1'b0;
  int inject_every = 40;
  int inject_double_percent = 25;
  int inject_cancel_percent = 10;
  int inject_aim_percent = 20;
  longint request_id = 0;
  longint request_writes = 0;
  longint request_cancels = 0;
  longint armed_cancels = 0;
  longint writes_on_take_edge = 0;
  longint writes_after_take_edge = 0;
  longint random_takes[2] = '{0, 0};
  longint takes_read = 0;
  longint flush_takes = 0;
  longint partial_passes = 0;
  longint take_cycle[int];
  bit passed_words[int];
  bit request_taken[longint];

  // Per-chip driver state
  bit taken[Chips];
  Frag truncate_plans[Chips][$];
  int sent_counter[Chips];
  bit [Chips-1:0] sync_wait;
  bit [Chips-1:0] sync_member;
  bit [Chips-1:0] at_barrier;
  bit barrier_go;
  int sync_age;
  int sync_patience;
  int barrier_age;
  bit sync_go;
  int sync_records;
  bit trunc_request[Chips];
  logic [EntryW-1:0] trunc_entry[Chips];
  longint trunc_cycle[Chips];

  // Parser model at a chip reset: -1 picks at random, else one of the outcomes below
  typedef enum int {
    ParserClosed = 0,
    ParserOpen   = 1,
    ParserUnseen = 2
  } parser_reset_e;
  bit reset_handled[Chips];
  int reset_parser_mode[Chips];
  int reset_prefix[Chips];

  // Directed fragments, sent even while traffic is stopped
  int directed_records[Chips];
  int directed_trailer_gap[Chips];
  Frag directed_frag[Chips];

  // Streams of directed fragments, and records of a fixed hit count, while above zero
  int stream_records[Chips] = '{default: 0};
  int record_hits[Chips] = '{default: 0};

  // Scheduler drive
  logic sched_desc_valid;
  gld_desc_req_t sched_desc;
  logic fast_desc;

  // Descriptor reads held for a directed case, which picks its own
  bit desc_hold;
  Frag desc_pick;

  // Reader marks and corrupt descriptors of one chip on one edge
  longint double_mark_edges[Chips];
  longint last_double_mark[Chips];
  longint last_reader_mark[Chips];
  longint last_corrupt_desc[Chips];

  // Strand race
  bit race_watch;
  int race_chip;
  int race_max_lost;
  int race_hits[Chips];

  // Rebuild asked for on the edge of a grant
  bit rebuild_watch;
  int rebuild_chip;
  int rebuild_hits;
  bit rebuild_broken;

  for (genvar c = 0; c < Chips; c++) begin : gen_truncate
    assign writer_truncate[c] = trunc_request[c] && writer_active[c]
        && (writer_entry[c] == trunc_entry[c]);
  end

  assign desc_req_valid = sched_desc_valid || (fast_desc && done_valid);
  assign desc_req = (fast_desc && done_valid) ?
      '{entry: done.entry, chip: done.chip}
      : sched_desc;

  function automatic int ceil_div(int value, int divisor);
    return (value + divisor - 1) / divisor;
  endfunction

  function automatic int kept_bits(Frag f, int count);
    int total = 0;
    for (int i = 0; i < count; i++) total += f.len[i];
    return total;
  endfunction

  // Reference packing of a record: address, hit map, then one ToT per hit, LSB first
  function automatic void make_record(Frag f, logic [RegionAddrW-1:0] address,
                                      logic [HitMapW-1:0] hit_map, logic [HitMapW*TotW-1:0] tot);
    logic [RecordMaxW-1:0] bits = '0;
    int position = 0;
    for (int b = 0; b < RegionAddrW; b++) bits[position++] = address[b];
    for (int b = 0; b < HitMapW; b++) bits[position++] = hit_map[b];
    for (int pixel = 0; pixel < HitMapW; pixel++) begin
      if (hit_map[pixel]) begin
        for (int b = 0; b < TotW; b++) bits[position++] = tot[pixel*TotW+b];
      end
    end
    f.bits.push_back(bits);
    f.len.push_back(position);
  endfunction

  function automatic logic [UpW-1:0] payload_word(Frag f, int index);
    logic [UpW-1:0] word = '0;
    int start = 0;
    for (int r = 0; r < f.kept; r++) begin
      for (int b = 0; b < f.len[r]; b++) begin
        if ((start + b) / UpW == index) word[(start+b)%UpW] = f.bits[r][b];
      end
      start += f.len[r];
    end
    return word;
  endfunction

  function automatic gld_token_t record_token(Frag f, int index);
    gld_token_t t = '0;
    int position = 0;
    t.kind = TokenRecord;
    for (int b = 0; b < RegionAddrW; b++) t.region.address[b] = f.bits[index][position++];
    for (int b = 0; b < HitMapW; b++) t.region.hit_map[b] = f.bits[index][position++];
    for (int pixel = 0; pixel < HitMapW; pixel++) begin
      if (t.region.hit_map[pixel]) begin
        for (int b = 0; b < TotW; b++) t.region.tot[pixel*TotW+b] = f.bits[index][position++];
      end
    end
    t.entry = EntryW'(f.entry);
    return t;
  endfunction

  function automatic Frag build_frag(int c, int records);
    Frag f = new();
    f.id = next_id++;
    f.chip = c;
    f.entry = -1;
    f.predicted = 0;
    f.close_kind = CloseOpen;
    f.trailer_truncated = ($urandom_range(99) < 10);
    f.trailer_crc = ($urandom_range(99) < 10);
    f.drop_trailer = ($urandom_range(99) < drop_trailer_percent);
    f.truncate_plan = ($urandom_range(99) < truncate_percent);
    f.truncate_delay = $urandom_range(1, 12);
    for (int r = 0; r < records; r++) begin
      logic [HitMapW-1:0] hit_map;
      logic [HitMapW*TotW-1:0] tot = '0;
      int hits = $urandom_range(1, HitMapW);
      if (record_hits[c] > 0) hits = record_hits[c];
      hit_map = '0;
      while ($countones(hit_map) < hits) hit_map[$urandom_range(HitMapW-1)] = 1'b1;
      for (int pixel = 0; pixel < HitMapW; pixel++) begin
        if (hit_map[pixel]) tot[pixel*TotW+:TotW] = TotW'($urandom());
      end
      make_record(f, RegionAddrW'($urandom()), hit_map, tot);
    end
    return f;
  endfunction

  // Exact model of the keep rule: credit, page quota and descriptor size
  function automatic bit model_keep(Frag f, int len);
    int needs_page;
    int pool_size;
    int pool_total = 0;
    int pool_free;
    bit page_ok;
    if (f.cut) return 1'b0;
    needs_page = (len > f.room);
    pool_size  = (4 * cfg.guarantee_pages >= Pages) ? 0 : Pages - 4 * cfg.guarantee_pages;
    foreach (chip_pages[c]) begin
      if (chip_pages[c] > cfg.guarantee_pages) pool_total += chip_pages[c] - cfg.guarantee_pages;
    end
    pool_free = (pool_size > pool_total) ? pool_size - pool_total : 0;
    page_ok = !needs_page || (chip_pages[f.chip] < cfg.guarantee_pages)
        || (((chip_pages[f.chip] - cfg.guarantee_pages) * 8) < (pool_free << cfg.pool_alpha_log2));
    if (credit[f.chip] < 16 * len || !page_ok || f.predicted >= 4095) return 1'b0;
    credit[f.chip] -= 16 * len;
    if (needs_page) begin
      f.room += 512 - len;
      f.pages_taken++;
      chip_pages[f.chip]++;
    end else begin
      f.room -= len;
    end
    return 1'b1;
  endfunction

  // Pages one chip can hold alone: its guarantee plus the pool pages the alpha rule allows
  function automatic int quota_limit();
    int pool = Pages - 4 * cfg.guarantee_pages;
    int taken = 0;
    while (taken * 8 < ((pool - taken) << cfg.pool_alpha_log2)) taken++;
    return cfg.guarantee_pages + taken;
  endfunction

  function automatic void close_frag(Frag f, close_kind_e kind);
    f.close_kind = kind;
    f.close_cycle = cycle;
    case (kind)
      // Where the model's cut is not exact, the descriptor tells whether a record was cut
      CloseTrailer: begin
        if (exact_prediction && f.cut && !f.trailer_truncated) begin
          expected_fragment_truncated[f.chip]++;
        end
      end
      CloseTruncate: begin
        count_pending[f.chip] = 1'b1;
        truncate_closes++;
      end
      default: begin
        expected_fragment_truncated[f.chip]++;
        header_closes++;
      end
    endcase
    open_frag[f.chip] = null;
  endfunction

  // Monitor of the writer ports, one pass a cycle before any DUT flop moves
  always @(posedge clk) begin
    automatic int trailers = 0;
    if (rst_n && midreset_cycle != 0 && cycle == midreset_cycle) begin
      first_edge_headers = 0;
      for (int c = 0; c < Chips; c++) begin
        if (token_valid[c] && token_ready[c] && token[c].kind == TokenHeader) first_edge_headers++;
      end
    end
    if (rst_n) begin
      for (int c = 0; c < Chips; c++) begin
        automatic Frag f = open_frag[c];
        automatic bit  handshake = intake_taken[c];
        taken[c] = token_valid[c] && token_ready[c];
        if (counts[c].regions_truncated > 1) begin
          $error("chip %0d: regions_truncated increment %0d", c, counts[c].regions_truncated);
          errors++;
        end
        seen_regions_truncated[c] += counts[c].regions_truncated;
        seen_fragment_truncated[c] += counts[c].fragment_truncated;
        if (exact_prediction && seen_fragment_truncated[c] != expected_fragment_truncated[c]) begin
          $error("chip %0d: fragments truncated %0d at cycle %0d, expected %0d", c,
                 seen_fragment_truncated[c], cycle, expected_fragment_truncated[c]);
          errors++;
          expected_fragment_truncated[c] = seen_fragment_truncated[c];
        end

        // The writer opens at the header, or once it has closed the fragment that the header met,
        // and obeys a truncation order from the cycle after
        if (f != null && f.open_cycle == 0 && cycle > f.header_cycle && writer_active[c]
            && writer_entry[c] == EntryW'(f.entry)) begin
          f.open_cycle = cycle;
        end

        // A truncation order has priority over any token. The writer ignores it in its first
        // cycle, but the bound still counts from there.
        if (f != null && writer_truncate[c] && f.open_cycle != 0 && f.order_cycle == 0) begin
          f.order_cycle = cycle;
        end
        if (f != null && writer_truncate[c] && f.open_cycle != 0 && cycle > f.open_cycle) begin
          if (handshake) begin
            $error("chip %0d: token taken while truncation closes the fragment", c);
            errors++;
          end
          close_frag(f, CloseTruncate);
          trunc_cycle[c] = f.order_cycle;
          done_wait[c] = 0;
          write_refused[c] = (u_dut.buf_write_valid[c] && !u_dut.buf_write_ready[c])
              || (u_dut.link_write_valid[c] && !u_dut.link_write_ready[c]);
          f = null;
        end

        if (handshake) begin
          case (intake_token[c].kind)
            TokenHeader: begin
              automatic Frag next = sent_frags[c].pop_front();
              if (f != null) close_frag(f, CloseHeader);
              if (count_pending[c]) begin
                expected_fragment_truncated[c]++;
                count_pending[c] = 1'b0;
              end
              if (next == null || intake_token[c].entry != EntryW'(next.entry)) begin
                $error("chip %0d: testbench lost track of its headers", c);
                errors++;
              end else begin
                next.header_cycle = cycle;
                next.room = 0;
                open_frag[c] = next;
                wait_done[c].push_back(next);
              end
            end
            TokenRecord: begin
              records_taken[c]++;
              if (f != null) begin
                automatic int len = record_length(intake_token[c].region.hit_map);
                f.accepted++;
                f.accepted_bits += len;
                // A chip reset cuts the fragment but leaves it open for its trailer
                if (chip_reset[c]) begin
                  if (!f.reset_cut) f.reset_limit = f.accepted - 1;
                  f.reset_cut = 1'b1;
                  f.cut = 1'b1;
                end else if (model_keep(f, len)) begin
                  f.predicted++;
                end else begin
                  f.cut = 1'b1;
                end
              end
            end
            default: begin
              // The sender counted every trailer it marked
              if (intake_token[c].truncated) sender_marked[c]++;
              if (f != null) begin
                close_frag(f, CloseTrailer);
                trailers++;
              end else if (count_pending[c]) begin
                if (!intake_token[c].truncated) expected_fragment_truncated[c]++;
                count_pending[c] = 1'b0;
              end
            end
          endcase
        end
      end
      if (trailers >= 2 && (read_valid != '0 || reading.size() != 0)) multi_trailer_cycles++;
      if (trailers == Chips && (read_valid != '0 || reading.size() != 0)) four_trailer_cycles++;
      for (int c = 0; c < Chips; c++) begin
        credit[c] = credit[c] + cfg.credit_rate;
        if (credit[c] > 512 * longint'(cfg.credit_depth))
          credit[c] = 512 * longint'(cfg.credit_depth);
      end
    end else begin
      for (int c = 0; c < Chips; c++) begin
        taken[c]  = 1'b0;
        credit[c] = 512 * longint'(cfg.credit_depth);
      end
    end
  end

  // Table and scheduler monitor: dones first, so that a read on the done cycle finds its fragment
  always @(posedge clk) begin
    if (rst_n && done_valid) begin
      automatic int  c = done.chip;
      automatic Frag f;
      if (wait_done[c].size() == 0) begin
        $error("done for chip %0d entry %0d with no fragment open", c, done.entry);
        errors++;
      end else begin
        f = wait_done[c].pop_front();
        f.done_seen = 1'b1;
        if (done.entry != EntryW'(f.entry)) begin
          $error("chip %0d: done for entry %0d, expected %0d", c, done.entry, f.entry);
          errors++;
        end
        if (f.close_kind == CloseOpen) begin
          $error("chip %0d entry %0d: done while the fragment is still open", c, f.entry);
          errors++;
        end
        // Each cycle that the done request waits behind another writer's comes on top
        if (f.close_kind == CloseTruncate) begin
          automatic int latency = int'(cycle - trunc_cycle[c]);
          last_truncate_latency[c] = latency;
          if (latency > max_truncate_latency) max_truncate_latency = latency;
          if (latency - done_wait[c] > max_truncate_alone) begin
            max_truncate_alone = latency - done_wait[c];
          end
          if (latency - done_wait[c] > int'(TruncateBound) || done_wait[c] > int'(Chips) - 1) begin
            $error("chip %0d entry %0d: %0d cycles from truncation to done, %0d of them behind other done requests, bound %0d",
                   c, f.entry, latency, done_wait[c], TruncateBound);
            errors++;
          end
          if (!write_refused[c] && done_wait[c] == 0) begin
            if (latency > max_truncate_granted) max_truncate_granted = latency;
            if (latency > int'(GrantedBound)) begin
              $error("chip %0d entry %0d: %0d cycles from truncation to done with every write granted, bound %0d",
                     c, f.entry, latency, GrantedBound);
              errors++;
            end
          end
        end
        if (trunc_request[c] && trunc_entry[c] == EntryW'(f.entry)) trunc_request[c] = 1'b0;
        done_pool.push_back(f);
        frags_done++;
      end
    end
    if (rst_n) begin
      if (desc_inflight.size() != 0 && desc_due[0] == cycle) begin
        automatic Frag f = desc_inflight.pop_front();
        void'(desc_due.pop_front());
        if (!desc_rsp_valid) begin
          $error("descriptor response missing two cycles after the request");
          errors++;
        end else if (f.desc_double) begin
          check_lost_descriptor(f);
        end else begin
          if (desc_rsp_corrupt !== 1'b0) begin
            $error("frag %0d: descriptor marked corrupt with no double error", f.id);
            errors++;
          end
          check_descriptor(f, desc_rsp);
        end
      end else if (desc_rsp_valid) begin
        $error("descriptor response with no request two cycles before");
        errors++;
      end
      if (desc_req_valid) begin
        automatic Frag f = null;
        foreach (done_pool[i]) begin
          if (done_pool[i].chip == desc_req.chip && EntryW'(done_pool[i].entry) == desc_req.entry)
          begin
            f = done_pool[i];
            done_pool.delete(i);
            break;
          end
        end
        if (f == null) begin
          $error("testbench read a descriptor that is not done");
          errors++;
        end else begin
          desc_inflight.push_back(f);
          desc_due.push_back(cycle + 2);
        end
      end
    end
  end

  task automatic check_descriptor(Frag f, gld_desc_t desc);
    bit expect_truncated;
    f.kept = desc.regions;
    if (f.kept > f.accepted) begin
      $error("frag %0d: %0d regions kept of %0d taken", f.id, f.kept, f.accepted);
      errors++;
      f.kept = f.accepted;
    end
    if (exact_prediction && f.kept != f.predicted) begin
      $error("frag %0d chip %0d: %0d regions kept, model keeps %0d of %0d", f.id, f.chip, f.kept,
             f.predicted, f.accepted);
      errors++;
    end
    f.words = ceil_div(kept_bits(f, f.kept), UpW);
    f.total_words = f.words;
    f.pages = ceil_div(f.words, PageLanes);
    f.freed_pages = f.pages;
    f.head  = desc.head_page;
    if (desc.words != FragWordsW'(f.words)) begin
      $error("frag %0d: descriptor words %0d, expected %0d", f.id, desc.words, f.words);
      errors++;
    end
    check_tail(f, desc);
    if (inject_random) check_inject_words(f);
    expect_truncated = (f.kept < f.accepted) || (f.close_kind != CloseTrailer)
        || f.trailer_truncated;
    if (desc.truncated != expect_truncated) begin
      $error("frag %0d: truncated %0b, expected %0b (close %s, kept %0d of %0d)", f.id,
             desc.truncated, expect_truncated, f.close_kind.name(), f.kept, f.accepted);
      errors++;
    end
    if (desc.crc_error != ((f.close_kind == CloseTrailer) && f.trailer_crc)) begin
      $error("frag %0d: crc_error %0b, expected %0b", f.id, desc.crc_error,
             (f.close_kind == CloseTrailer) && f.trailer_crc);
      errors++;
    end
    f.desc_checked   = 1'b1;
    f.desc_truncated = desc.truncated;
    if (desc.truncated) truncated_descs[f.chip]++;
    if (f.reset_cut) begin
      reset_cut_frags++;
      if (f.kept > f.reset_limit) begin
        $error("frag %0d chip %0d: %0d regions kept, but the chip reset came after %0d", f.id,
               f.chip, f.kept, f.reset_limit);
        errors++;
      end
    end
    if (f.kept < f.accepted) cut_frags++;
    if (!exact_prediction && f.close_kind == CloseTrailer && f.kept < f.accepted
        && !f.trailer_truncated) begin
      expected_fragment_truncated[f.chip]++;
    end
    records_kept[f.chip] += f.kept;
    if (f.words == 0) begin
      zero_word_frags++;
      if (desc.head_page != '0) begin
        $error("frag %0d: empty fragment names head page %0d", f.id, desc.head_page);
        errors++;
      end
      release_slot(f);
    end else begin
      foreach (read_pool[i]) begin
        if (read_pool[i].head == f.head) begin
          $error("frag %0d: head page %0d already heads frag %0d", f.id, f.head, read_pool[i].id);
          errors++;
        end
      end
      // A reader frees each page after its last word, so the head page of a long fragment can
      // head a new one while the rest is still being read
      foreach (reading[i]) begin
        if (reading[i].head == f.head && page_returned[f.head] <= reading[i].read_from) begin
          $error("frag %0d: head page %0d is still being read", f.id, f.head);
          errors++;
        end
      end
      read_pool.push_back(f);
    end
  endtask

  // Tail lanes: the words of the last buffer word when it holds one to three, zero above them
  // and zero when the last word is full or there is none
  function automatic void check_tail(Frag f, gld_desc_t desc);
    int first = (f.words / Lanes) * Lanes;
    for (int lane = 0; lane < TailLanes; lane++) begin
      logic [UpW-1:0] expected = '0;
      if (f.words % Lanes != 0 && first + lane < f.words) expected = payload_word(f, first + lane);
      if (desc.tail[lane] !== expected) begin
        $error("frag %0d: descriptor tail lane %0d is %h, expected %h (%0d words)", f.id, lane,
               desc.tail[lane], expected, f.words);
        errors++;
      end
    end
    if (f.words % Lanes != 0) tails_checked++;
  endfunction

  // A descriptor with a double error: zero words, marked corrupt, chain stranded. The testbench
  // books the fragment with the descriptor it flipped, so the region counts still balance.
  task automatic check_lost_descriptor(Frag f);
    if (desc_rsp_corrupt !== 1'b1 || desc_rsp !== '0) begin
      $error("frag %0d: descriptor with a double error answered %h, corrupt %0b", f.id, desc_rsp,
             desc_rsp_corrupt);
      errors++;
    end
    check_descriptor(f, f.true_desc);
    if (f.words != 0) begin
      foreach (read_pool[i]) begin
        if (read_pool[i] == f) begin
          read_pool.delete(i);
          break;
        end
      end
      stranded_pages += f.pages;
      release_slot(f);
    end
  endtask

  function automatic void release_slot(Frag f);
    slot_busy[f.entry][f.chip] = 1'b0;
    live_frags[f.chip]--;
    chip_pages[f.chip] -= f.pages_taken;
  endfunction

  // A fragment is read back once the reader has sent its full words and freed its chain
  function automatic void finish_read(Frag f);
    if (f.words != 0 || !f.freed) return;
    foreach (reading[i]) begin
      if (reading[i] == f) begin
        reading.delete(i);
        break;
      end
    end
    release_slot(f);
  endfunction

  // Scheduler: descriptor reads in random order, and at once after a done for some
  always @(negedge clk) begin
    stamp_fatal_reads();
    sched_desc_valid <= 1'b0;
    fast_desc <= 1'b0;
    if (rst_n) begin
      if (desc_hold) begin
        if (desc_pick != null) begin
          sched_desc_valid <= 1'b1;
          sched_desc <= '{entry: EntryW'(desc_pick.entry), chip: ChipW'(desc_pick.chip)};
          desc_pick = null;
        end
      end else if (done_valid && $urandom_range(99) < fast_desc_percent) begin
        fast_desc <= 1'b1;
        fast_desc_reads++;
      end else if (done_pool.size() != 0 && $urandom_range(99) < 40) begin
        automatic int pick = $urandom_range(done_pool.size() - 1);
        sched_desc_valid <= 1'b1;
        sched_desc <= '{
            entry: EntryW'(done_pool[pick].entry),
            chip: ChipW'(done_pool[pick].chip)
        };
      end
    end
  end

  // Scheduler: read commands and payload checks, one scheduler per reader. A fragment goes to
  // whichever reader picks it first, so flips land on both readers' paths.
  int active_readers;
  int command_percent;
  bit command_taken[Readers];
  Frag command_frag[Readers];
  Frag command_pick[Readers];
  int reader_ready_percent[Readers];

  for (genvar u = 0; u < Readers; u++) begin : gen_scheduler
    always @(negedge clk) begin
      if (!rst_n) begin
        read_cmd_valid[u] <= 1'b0;
        read_ready[u] <= 1'b0;
      end else begin
        read_ready[u] <= ($urandom_range(99) < reader_ready_percent[u]);
        if (read_cmd_valid[u] && command_taken[u]) read_cmd_valid[u] <= 1'b0;
        if (!read_cmd_valid[u] || command_taken[u]) begin
          automatic Frag f = null;
          if (command_pick[u] != null) begin
            f = command_pick[u];
            command_pick[u] = null;
            foreach (read_pool[i]) begin
              if (read_pool[i] == f) begin
                read_pool.delete(i);
                break;
              end
            end
          end else if (u < active_readers && !hold_reads && read_pool.size() != 0
                       && $urandom_range(99) < command_percent) begin
            automatic int pick = $urandom_range(read_pool.size() - 1);
            f = read_pool[pick];
            read_pool.delete(pick);
          end
          if (f != null) begin
            reading.push_back(f);
            command_frag[u] = f;
            read_cmd_valid[u] <= 1'b1;
            read_cmd[u] <= read_command(PageW'(f.head), FragWordsW'(f.words), ChipW'(f.chip));
          end
        end
      end
    end

    always @(posedge clk) begin
      command_taken[u] = read_cmd_valid[u] && read_cmd_ready[u];
      if (rst_n) begin
        // The reader sends only the fragment's full buffer words. The payload words of a partial
        // last word come with the descriptor, which check_descriptor compares.
        if (command_taken[u] && expected_words[u].size() == 0 && !read_valid[u]
            && command_frag[u].words >= 4) begin
          first_word_from[u] = cycle;
        end
        if (command_taken[u]) begin
          automatic Frag f = command_frag[u];
          f.read_from = cycle;
          f.reader_lanes = 4 * (f.words / 4);
          f.words = f.reader_lanes;
          f.freed = 1'b0;
          awaiting_free[u].push_back(f);
          reader_frags[u]++;
          if (f.ecc_touched) reader_flipped[u]++;
          for (int w = 0; w < f.words; w++) begin
            expected_words[u].push_back(payload_word(f, w));
            expected_owner[u].push_back(f);
            expected_since[u].push_back(cycle);
          end
        end

        // Each chain ends with one release marked last. A fragment of one to three words frees its
        // only page as its command is taken, which may pass the pages of longer chains. Those are
        // freed in command order, each chain from its head page on, with the page marked last after
        // every other page of the chain, so that the chip's stored chain is never counted gone
        // while one of its pages is still charged. Only then, and once its words are in, is the
        // fragment read back.
        if (u_dut.reader_release_valid[u] && u_dut.reader_release_ready[u]) begin
          automatic int page = int'(u_dut.reader_release_page[u].page);
          automatic bit last = u_dut.reader_release_page[u].last;
          automatic Frag f = null;
          foreach (awaiting_free[u][i]) begin
            if (awaiting_free[u][i].total_words < 4 && awaiting_free[u][i].head == page) begin
              f = awaiting_free[u][i];
              awaiting_free[u].delete(i);
              short_frees[u]++;
              if (!last) begin
                $error("reader %0d frag %0d: its only page %0d freed without the chain end", u,
                       f.id, page);
                errors++;
              end
              break;
            end
          end
          if (f == null) begin
            if (chain_releases[u] == 0) chain_first[u] = page;
            chain_releases[u]++;
          end
          if (f == null && last) begin
            foreach (awaiting_free[u][i]) begin
              if (awaiting_free[u][i].total_words >= 4) begin
                f = awaiting_free[u][i];
                awaiting_free[u].delete(i);
                break;
              end
            end
            if (f == null) begin
              $error("reader %0d: chain end of page %0d with no chain being read", u, page);
              errors++;
            end else if (chain_first[u] != f.head || chain_releases[u] != f.freed_pages) begin
              $error("reader %0d frag %0d: chain from page %0d freed as %0d pages from page %0d, the chain end last",
                     u, f.id, f.head, chain_releases[u], chain_first[u]);
              errors++;
            end
            chain_releases[u] = 0;
          end
          if (f != null) begin
            if (u_dut.reader_release_page[u].owner != ChipW'(f.chip)) begin
              $error("reader %0d frag %0d: chain end freed for chip %0d, expected %0d", u, f.id,
                     u_dut.reader_release_page[u].owner, f.chip);
              errors++;
            end
            if (f.pages > 1 && page != f.head && f.freed_pages == f.pages
                && f.total_words % PageLanes != 0 && f.total_words % PageLanes < 4) begin
              empty_chain_ends[u]++;
            end
            f.freed = 1'b1;
            finish_read(f);
          end
        end
        // A word owed for longer than the first-word latency and not offered is a bubble
        if (read_ready[u] && expected_since[u].size() != 0
            && cycle - expected_since[u][0] > FirstWordLatency) begin
          read_cycles[u]++;
          if (!read_valid[u]) read_bubbles[u]++;
        end
        if (first_word_from[u] != 0 && read_valid[u]) begin
          automatic int latency = int'(cycle - first_word_from[u]);
          if (latency > max_first_word_latency[u]) max_first_word_latency[u] = latency;
          first_word_from[u] = 0;
        end
        if (read_valid[u] && read_ready[u]) begin
          if (expected_words[u].size() == 0) begin
            $error("reader %0d: word %08h with no command outstanding", u, read_data[u]);
            errors++;
          end else begin
            automatic logic [UpW-1:0] expected = expected_words[u].pop_front();
            automatic Frag f = expected_owner[u].pop_front();
            automatic int lane = f.reader_lanes - f.words;
            automatic bit want_corrupt = f.corrupt_lane.exists(lane) || (lane >= f.zero_from);
            void'(expected_since[u].pop_front());
            if (lane >= f.zero_from) expected = '0;
            else if (f.lane_xor.exists(lane)) expected = expected ^ f.lane_xor[lane];
            f.words--;
            words_checked++;
            reader_words[u]++;
            if (want_corrupt) corrupt_words_checked++;
            if (read_data[u] !== expected) begin
              $error("reader %0d frag %0d chip %0d: read word %08h, expected %08h", u, f.id,
                     f.chip, read_data[u], expected);
              errors++;
            end
            if (read_corrupt[u] !== want_corrupt) begin
              $error("reader %0d frag %0d chip %0d word %0d: read_corrupt %0b, expected %0b", u,
                     f.id, f.chip, lane, read_corrupt[u], want_corrupt);
              errors++;
            end
            finish_read(f);
          end
        end
      end
    end
  end

  // Longest wait of each client of the buffer port, from its request to its grant
  int reader_wait[Readers];
  int writer_wait[Chips];
  int max_reader_wait[Readers];
  int max_writer_wait[Chips];

  // A reader with a word at its page queue's head and room in its prefetch path must ask for the
  // port on every cycle, and is then granted within four cycles. The counts below show how often
  // it read a page's last word with its release FIFO at the empty-page limit, how often a page
  // freed without a read waited for that limit, how full each release FIFO got, and how often the
  // fetcher had room but waited for the walker.
  int want_wait[Readers];
  int max_want_wait[Readers];
  longint unasked_cycles[Readers];
  longint first_unasked[Readers];
  longint busy_last_words[Readers];
  longint empty_waits[Readers];
  longint empty_frees[Readers];
  int max_release_count[Readers];
  longint walker_behind_cycles[Readers];
  longint head_link_waits[Readers];
  longint head_reads_undecided[Readers];
  int return_wait[Chips];
  int max_return_wait[Chips];

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (reader_wait[u]) reader_wait[u] = 0;
      foreach (writer_wait[c]) writer_wait[c] = 0;
      foreach (want_wait[u]) want_wait[u] = 0;
      foreach (return_wait[c]) return_wait[c] = 0;
    end else begin
      for (int u = 0; u < Readers; u++) begin
        if (u_dut.buf_read_request[u] && !u_dut.buf_read_grant[u]) begin
          reader_wait[u]++;
          if (reader_wait[u] > max_reader_wait[u]) max_reader_wait[u] = reader_wait[u];
        end else begin
          reader_wait[u] = 0;
        end
        if (reader_wants[u] && !u_dut.buf_read_request[u]) begin
          if (unasked_cycles[u] == 0) first_unasked[u] = cycle;
          unasked_cycles[u]++;
        end
        if (reader_wants[u] && !u_dut.buf_read_grant[u]) begin
          want_wait[u]++;
          if (want_wait[u] > max_want_wait[u]) max_want_wait[u] = want_wait[u];
        end else begin
          want_wait[u] = 0;
        end
        if (u_dut.buf_read_grant[u] && reader_last_word[u] && reader_release_count[u] >= 2) begin
          busy_last_words[u]++;
        end
        if (reader_empty_wait[u]) empty_waits[u]++;
        if (reader_empty_free[u] || reader_short_move[u]) empty_frees[u]++;
        if (reader_release_count[u] > max_release_count[u]) begin
          max_release_count[u] = reader_release_count[u];
        end
        if (reader_walker_behind[u]) walker_behind_cycles[u]++;
        if (reader_head_link_wait[u]) head_link_waits[u]++;
        if (u_dut.buf_read_grant[u] && reader_last_word[u] && reader_head_undecided[u]) begin
          head_reads_undecided[u]++;
        end
      end
      for (int c = 0; c < Chips; c++) begin
        if (u_dut.buf_write_valid[c] && !u_dut.buf_write_ready[c]) begin
          writer_wait[c]++;
          if (writer_wait[c] > max_writer_wait[c]) max_writer_wait[c] = writer_wait[c];
        end else begin
          writer_wait[c] = 0;
        end
        if (u_dut.spare_return_valid[c] && !u_dut.spare_return_ready[c]) begin
          return_wait[c]++;
          if (return_wait[c] > max_return_wait[c]) max_return_wait[c] = return_wait[c];
        end else begin
          return_wait[c] = 0;
        end
        if (u_dut.done_request_valid[c] && !u_dut.done_request_ready[c]) done_wait[c]++;
        if (u_dut.buf_write_valid[c] && !u_dut.buf_write_ready[c]) write_refused[c] = 1'b1;
        // A link entry is a write too, and the other writers' link entries can hold it
        if (u_dut.link_write_valid[c] && !u_dut.link_write_ready[c]) write_refused[c] = 1'b1;
      end
    end
  end

  // Page ownership from the ports, every cycle
  always @(posedge clk) begin
    ecc_monitor();
    if (rst_n) begin
      automatic int held = 0;
      automatic int upper = Chips;
      automatic int free_pages = int'(u_dut.u_page_alloc.free_pages);
      foreach (read_pool[i]) held += read_pool[i].pages;
      upper += held;
      foreach (reading[i]) upper += reading[i].pages;
      foreach (done_pool[i]) upper += ceil_div(done_pool[i].accepted_bits, 512);
      foreach (desc_inflight[i]) upper += ceil_div(desc_inflight[i].accepted_bits, 512);
      upper += stranded_pages + int'(u_dut.u_page_alloc.lost_pages);
      for (int c = 0; c < Chips; c++) begin
        foreach (wait_done[c][i]) upper += ceil_div(wait_done[c][i].accepted_bits, 512);
      end
      if (int'(used_pages) + free_pages != Pages) begin
        $error("used pages %0d and free pages %0d do not add up", used_pages, free_pages);
        errors++;
      end
      if (int'(used_pages) < held || int'(used_pages) > upper) begin
        $error("used pages %0d outside %0d to %0d", used_pages, held, upper);
        errors++;
      end
    end
  end

  // Each page between its grant and its release or return, from the allocator's ports. A page
  // granted while out, or handed back while free, means two owners. A rebuild takes every page
  // back.
  bit page_out[Pages];
  longint pages_granted = 0;

  function automatic void page_back(int page, string how);
    if (!page_out[page]) begin
      $error("page %0d %s while free", page, how);
      errors++;
    end
    page_out[page] = 1'b0;
    page_returned[page] = cycle;
  endfunction

  always @(posedge clk) begin
    if (!rst_n || u_dut.u_page_alloc.rebuild) begin
      foreach (page_out[p]) page_out[p] = 1'b0;
    end else begin
      if (u_dut.release_valid && u_dut.release_ready) begin
        page_back(int'(u_dut.release_page.page), "released");
      end
      for (int c = 0; c < Chips; c++) begin
        if (u_dut.spare_return_valid[c] && u_dut.spare_return_ready[c]) begin
          page_back(int'(u_dut.spare_return_page[c]), "returned");
        end
      end
      if (u_dut.page_grant != '0) begin
        automatic int page = int'(u_dut.page_granted);
        pages_granted++;
        if (page_out[page]) begin
          $error("page %0d granted while out", page);
          errors++;
        end
        page_out[page] = 1'b1;
      end
    end
  end

  // Page accounting while a strand race runs
  always @(posedge clk) begin
    if (rst_n && race_watch) begin
      automatic int charged = 0;
      automatic int lost = int'(u_dut.u_page_alloc.lost_pages);
      for (int c = 0; c < Chips; c++) charged += int'(u_dut.u_page_alloc.quota[c].charged);
      if (int'(u_dut.u_page_alloc.free_pages) + charged + lost != Pages) begin
        $error("strand race on chip %0d: %0d free, %0d charged and %0d lost pages", race_chip,
               u_dut.u_page_alloc.free_pages, charged, lost);
        errors++;
      end
      // A rebuild drains the prefetched pages through the lost count, so we stop there
      if (!u_dut.u_page_alloc.loss.draining && lost > race_max_lost) race_max_lost = lost;
      if (u_dut.u_page_alloc.strand[race_chip] && u_dut.u_page_alloc.spare_taken[race_chip]) begin
        race_hits[race_chip]++;
      end
    end

    // Rebuild race. A grant on the edge that asks for the rebuild must not leave the drain running
    // with a page out, because grants stay held until the rebuild and the writer would wait for
    // ever. The check sits in this block because a new process would move the random streams of
    // the other modes.
    if (rst_n && rebuild_watch) begin
      if (u_dut.u_page_alloc.loss.draining && !u_dut.u_page_alloc.idle && !rebuild_broken) begin
        $error("rebuild race on chip %0d: drain running at cycle %0d with the buffer not idle",
               rebuild_chip, cycle);
        rebuild_broken = 1'b1;
        errors++;
      end
      if (u_dut.u_page_alloc.idle && u_dut.u_page_alloc.loss.lost != '0
          && u_dut.u_page_alloc.settled == '1 && !u_dut.u_page_alloc.loss.draining
          && u_dut.u_page_alloc.page_grant[rebuild_chip]) begin
        rebuild_hits++;
      end
    end
  end

  // Debug trace
  int trace_chip = -1;
  longint trace_from = 0;
  longint trace_to = 0;
  always @(posedge clk) begin
    if (trace_chip >= 0 && cycle >= trace_from && cycle <= trace_to) begin
      $display(
          "%0d: v%0b r%0b kind %0d entry %0d trunc %0b tflag %0b | wt %0b act %0b went %0d st %0d pend %0b cut %0b | ft %0b",
          cycle, token_valid[trace_chip], token_ready[trace_chip], token[trace_chip].kind,
          token[trace_chip].entry, token[trace_chip].truncated, token[trace_chip].truncated,
          writer_truncate[trace_chip], writer_active[trace_chip], writer_entry[trace_chip],
          u_dut.gen_writer[0].u_writer.state, u_dut.gen_writer[0].u_writer.count_pending,
          u_dut.gen_writer[0].u_writer.frag_cut, counts[trace_chip].fragment_truncated);
      $display("   seen %0d expected %0d pend %0b", seen_fragment_truncated[trace_chip],
               expected_fragment_truncated[trace_chip], count_pending[trace_chip]);
    end
  end

  // Parser at a chip reset. A fragment it had open ends with the tokens already on their way
  // and a trailer marked truncated, which the parser counts. A fragment whose trailer it had
  // passed goes on unchanged, and one whose header it never saw is not sent at all.
  function automatic void parser_reset(int c, Frag f, ref gld_token_t items[$], ref int gaps[$],
                                       input bit header_sent);
    parser_reset_e outcome;
    gld_token_t kept_items[$];
    int kept_gaps[$];
    int prefix;
    gld_token_t trailer = '0;
    bit has_trailer = (items[$].kind == TokenTrailer);
    if (reset_parser_mode[c] >= 0) begin
      outcome = parser_reset_e'(reset_parser_mode[c]);
    end else if (!header_sent && $urandom_range(99) < 30) begin
      outcome = ParserUnseen;
    end else if (has_trailer && $urandom_range(99) < 30) begin
      outcome = ParserClosed;
    end else begin
      outcome = ParserOpen;
    end
    prefix = (reset_prefix[c] >= 0) ? reset_prefix[c] : $urandom_range(3);
    case (outcome)
      ParserClosed: begin
      end
      ParserUnseen: begin
        void'(sent_frags[c].pop_back());
        if (truncate_plans[c].size() != 0 && truncate_plans[c][$] == f) begin
          void'(truncate_plans[c].pop_back());
        end
        release_slot(f);
        items.delete();
        gaps.delete();
      end
      default: begin
        foreach (items[i]) begin
          if (items[i].kind == TokenHeader || (items[i].kind == TokenRecord && prefix > 0)) begin
            if (items[i].kind == TokenRecord) prefix--;
            kept_items.push_back(items[i]);
            kept_gaps.push_back(gaps[i]);
          end
        end
        trailer.kind = TokenTrailer;
        trailer.entry = EntryW'(f.entry);
        trailer.truncated = 1'b1;
        kept_items.push_back(trailer);
        kept_gaps.push_back($urandom_range(2));
        items = kept_items;
        gaps = kept_gaps;
        f.trailer_truncated = 1'b1;
        f.trailer_crc = 1'b0;
        f.drop_trailer = 1'b0;
      end
    endcase
  endfunction

  // Chip drivers
  for (genvar c = 0; c < Chips; c++) begin : gen_driver
    initial begin
      gld_token_t items[$];
      int gaps[$];
      Frag current = null;
      bit header_sent = 1'b0;
      token_valid[c] = 1'b0;
      token[c] = '0;
      wait (rst_n);
      forever begin
        @(negedge clk);
        if (!rst_n || driver_flush) begin
          token_valid[c] = 1'b0;
          current = null;
          items.delete();
          gaps.delete();
          continue;
        end
        // The parser sees the reset at once, whatever the buffer is taking. A header already
        // offered counts as sent.
        if (!chip_reset[c]) reset_handled[c] = 1'b0;
        if (chip_reset[c] && !reset_handled[c]) begin
          reset_handled[c] = 1'b1;
          at_barrier[c] = 1'b0;
          sync_member[c] = 1'b0;
          if (current != null && items.size() != 0) begin
            parser_reset(c, current, items, gaps,
                         header_sent || (token_valid[c] && token[c].kind == TokenHeader));
            if (items.size() == 0) current = null;
          end
        end

        if (token_valid[c] && !taken[c]) continue;
        if (token_valid[c] && token[c].kind == TokenHeader) header_sent = 1'b1;
        token_valid[c] = 1'b0;

        if (items.size() == 0) begin
          automatic int records;
          automatic int entry;
          automatic int tries = 0;
          automatic bit directed = 1'b0;
          automatic gld_token_t header = '0;
          current = null;
          if (directed_records[c] >= 0) begin
            directed = 1'b1;
            records  = directed_records[c];
          end else begin
            // The parser takes no new fragment while its chip is in reset
            if (chip_reset[c] || stop_traffic || !chip_enabled[c]) continue;
            if (sent_counter[c] >= frags_per_chip || live_frags[c] >= live_limit) continue;
            if (sync_percent != 0 && (sync_wait[c] || $urandom_range(99) < sync_percent)) begin
              sync_wait[c] = 1'b1;
              if (!sync_go) continue;
              records = sync_records;
            end else begin
              records = ($urandom_range(99) < zero_percent) ? 0 :
                  $urandom_range(min_records, max_records);
            end
          end
          do begin
            entry = $urandom_range(Entries - 1);
            tries++;
          end while (slot_busy[entry][c] && tries < 200);
          if (slot_busy[entry][c]) continue;
          current = build_frag(c, records);
          current.entry = entry;
          if (directed) begin
            directed_records[c] = -1;
            directed_frag[c] = current;
            current.trailer_truncated = 1'b0;
            current.trailer_crc = 1'b0;
            current.drop_trailer = 1'b0;
            current.truncate_plan = 1'b0;
          end else begin
            sync_wait[c]   = 1'b0;
            current.sync   = sync_go;
            sync_member[c] = sync_go;
          end
          slot_busy[entry][c] = 1'b1;
          live_frags[c]++;
          sent_frags[c].push_back(current);
          header_sent  = 1'b0;
          header.kind  = TokenHeader;
          header.entry = EntryW'(entry);
          items.push_back(header);
          gaps.push_back(0);
          for (int r = 0; r < records; r++) begin
            items.push_back(record_token(current, r));
            if (directed || current.sync) gaps.push_back(0);
            else gaps.push_back(($urandom_range(99) < 70) ? 0 : $urandom_range(gap_max));
          end
          if (!current.drop_trailer || current.sync) begin
            automatic gld_token_t trailer = '0;
            trailer.kind = TokenTrailer;
            trailer.entry = EntryW'(entry);
            trailer.truncated = current.trailer_truncated;
            trailer.crc_error = current.trailer_crc;
            items.push_back(trailer);
            if (directed) gaps.push_back(directed_trailer_gap[c]);
            else gaps.push_back(current.sync ? -1 : $urandom_range(gap_max));
          end
          if (current.truncate_plan) truncate_plans[c].push_back(current);

          // A header that was already past the parser when the reset came
          if (directed && chip_reset[c]) parser_reset(c, current, items, gaps, header_sent);
        end

        // Synchronized trailers wait until every member of the group is ready
        if (gaps[0] < 0) begin
          at_barrier[c] = 1'b1;
          if (!barrier_go) continue;
          at_barrier[c] = 1'b0;
          sync_member[c] = 1'b0;
          gaps[0] = 0;
        end
        if (gaps[0] > 0) begin
          gaps[0]--;
          continue;
        end
        void'(gaps.pop_front());
        token[c] = items.pop_front();
        token_valid[c] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    for (int c = 0; c < Chips; c++) begin
      if (token_valid[c] && token_ready[c] && token[c].kind == TokenHeader) sent_counter[c]++;
    end
  end

  // A streaming chip gets its next fragment as soon as the driver has taken the last one
  always @(negedge clk) begin
    for (int c = 0; c < Chips; c++) begin
      if (stream_records[c] > 0 && directed_records[c] < 0) directed_records[c] = stream_records[c];
    end
  end

  // Truncation orders, as the table gives them at a deadline some cycles after the bind

  always @(negedge clk) begin
    for (int c = 0; c < Chips; c++) begin
      if (truncate_plans[c].size() != 0) begin
        automatic Frag target = truncate_plans[c][0];
        if (target.done_seen) begin
          void'(truncate_plans[c].pop_front());
        end else if (target.header_cycle != 0
            && cycle >= target.header_cycle + target.truncate_delay) begin
          trunc_entry[c]   = EntryW'(target.entry);
          trunc_request[c] = 1'b1;
          void'(truncate_plans[c].pop_front());
        end
      end
    end
  end

  // Synchronized fragments, so that trailers of two or four chips meet
  initial begin
    sync_go = 1'b0;
    barrier_go = 1'b0;
    sync_member = '0;
    at_barrier = '0;
    sync_records = 0;
    sync_age = 0;
    barrier_age = 0;
    forever begin
      @(negedge clk);
      #1ns;
      if (barrier_go) begin
        barrier_go = 1'b0;
      end else if (sync_member != '0 && (at_barrier & sync_member) == sync_member) begin
        // A few idle cycles let the write queues drain, so every trailer is taken at once
        barrier_age++;
        if (barrier_age > 4) begin
          barrier_go  = 1'b1;
          barrier_age = 0;
        end
      end
      if (sync_go) begin
        sync_go = 1'b0;
      end else if ((sync_wait & chip_enabled) != '0) begin
        automatic int waiting = 0;
        for (int c = 0; c < Chips; c++) begin
          if (sync_wait[c]) waiting++;
        end
        sync_age++;
        if (waiting == $countones(chip_enabled) || sync_age > sync_patience) begin
          sync_age = 0;
          sync_records = $urandom_range(1, max_records);
          sync_go = 1'b1;
        end
      end
    end
  end

  // Chip resets
  for (genvar c = 0; c < Chips; c++) begin : gen_chip_reset
    initial begin
      chip_reset[c] = 1'b0;
      wait (rst_n);
      forever begin
        @(negedge clk);
        if (reset_period != 0 && !stop_traffic && $urandom_range(reset_period) == 0) begin
          chip_reset[c] = 1'b1;
          repeat ($urandom_range(1, 20)) @(negedge clk);
          chip_reset[c] = 1'b0;
        end
      end
    end
  end

  // Buffer word bit: columns 0 to 127 hold data, 128 to 143 the check bits of codeword 0 then 1
  task automatic flip_buffer_bit(int address, int column);
    if (column < 64) begin
      `GLD_DATA_SLICE(0)[address][column] = ~`GLD_DATA_SLICE(0)[address][column];
    end else if (column < BufWordW) begin
      `GLD_DATA_SLICE(1)[address][column-64] = ~`GLD_DATA_SLICE(1)[address][column-64];
    end else begin
      automatic int row = address / 2;
      automatic int position = (address % 2) * 16 + column - BufWordW;
      `GLD_CHECK_ARRAY[row][position] = ~`GLD_CHECK_ARRAY[row][position];
    end
  endtask

  // Descriptor word bit: column c of the word is bit c mod 32 of slice c / 32, and the narrow
  // slice holds the columns from 128 up
  task automatic flip_desc_bit(int address, int position);
    automatic int column = position % DescSliceW;
    case (position / DescSliceW)
      0: `GLD_DESC_SLICE(0)[address][column] = ~`GLD_DESC_SLICE(0)[address][column];
      1: `GLD_DESC_SLICE(1)[address][column] = ~`GLD_DESC_SLICE(1)[address][column];
      2: `GLD_DESC_SLICE(2)[address][column] = ~`GLD_DESC_SLICE(2)[address][column];
      3: `GLD_DESC_SLICE(3)[address][column] = ~`GLD_DESC_SLICE(3)[address][column];
      default: begin
        column = position - DescSlices * DescSliceW;
        `GLD_DESC_NARROW[address][column] = ~`GLD_DESC_NARROW[address][column];
      end
    endcase
  endtask

  function automatic logic [DescStoredW-1:0] desc_stored(int address);
    return {`GLD_DESC_NARROW[address], `GLD_DESC_SLICE(3)[address], `GLD_DESC_SLICE(2)[address],
            `GLD_DESC_SLICE(1)[address], `GLD_DESC_SLICE(0)[address]};
  endfunction

  // Two distinct descriptor codeword bits
  function automatic void desc_flip_pair(output int first, output int second);
    first  = $urandom_range(DescCodeW - 1);
    second = (first + 1 + $urandom_range(DescCodeW - 2)) % DescCodeW;
  endfunction

  // A fatal error owed by a double flip, and the watch on the flipped word's next read
  function automatic void expect_fatal(fatal_array_e array, int address);
    expected_fatal.push_back('{array: int'(array), address: address, read_edge: -1});
    case (array)
      ArrayDescriptor: `GLD_DESC_MODEL.watch(8'(address));
      ArrayLink: `GLD_LINK_MODEL.watch(9'(address));
      default: `GLD_FREE_MODEL.watch(9'(address));
    endcase
  endfunction

  function automatic void forget_fatal(fatal_array_e array, int address);
    foreach (expected_fatal[i]) begin
      if (expected_fatal[i].array == int'(array) && expected_fatal[i].address == address
          && expected_fatal[i].read_edge < 0) begin
        expected_fatal.delete(i);
        return;
      end
    end
  endfunction

  // Reads of flipped words on the last rising edge, taken on the falling edge after it
  function automatic void stamp_fatal_reads();
    int address;
    for (int array = 0; array < 3; array++) begin
      forever begin
        bit found;
        case (array)
          0: found = `GLD_DESC_MODEL.take_read(address);
          1: found = `GLD_LINK_MODEL.take_read(address);
          default: found = `GLD_FREE_MODEL.take_read(address);
        endcase
        if (!found) break;
        foreach (expected_fatal[i]) begin
          if (expected_fatal[i].array == array && expected_fatal[i].address == address
              && expected_fatal[i].read_edge < 0) begin
            expected_fatal[i].read_edge = cycle - 1;
            break;
          end
        end
      end
    end

    // A word written again is watched no more, and a rebuild rewrites the FIFO
    while (`GLD_DESC_MODEL.take_write(address)) ;
    while (`GLD_LINK_MODEL.take_write(address)) ;
    while (`GLD_FREE_MODEL.take_write(address)) ;
  endfunction

  // A chain broken at its head page's link entry: the full words past the head page go out as
  // zero words marked corrupt, and the fragment counts as corrupted. When there are none, because
  // the pages left hold only the partial last word, which the descriptor carries, no payload is
  // lost and nothing is marked.
  function automatic int head_break_marks(Frag f);
    return (f.total_words < PageLanes + 4) ? 0 : 4 * (f.total_words / 4) - PageLanes;
  endfunction

  function automatic void break_after_head(Frag f);
    f.zero_from = PageLanes;
    f.freed_pages = 1;
    if (head_break_marks(f) != 0) expected_corrupted[f.chip]++;
  endfunction

  function automatic Frag pick_untouched(ref Frag pool[$], input int min_words);
    Frag candidates[$];
    foreach (pool[i]) begin
      if (!pool[i].ecc_touched && pool[i].words >= min_words) candidates.push_back(pool[i]);
    end
    if (candidates.size() == 0) return null;
    return candidates[$urandom_range(candidates.size() - 1)];
  endfunction

  // One flip or pair of flips in a word that will be read, with the outcome the specification
  // gives. Returns once the flip is made, or at once when no target is there.
  task automatic inject_one(int kind);
    Frag f;
    case (kind)
      // Full buffer word of a fragment whose descriptor was read and whose chain was not. A
      // partial last word is never read, so a flip there would never be seen.
      0, 1, 2, 3: begin
        int word;
        int address;
        f = pick_untouched(read_pool, 4);
        if (f == null) return;
        word = $urandom_range((f.total_words < PageLanes ? f.total_words / 4 : 4) - 1);
        address = f.head * WordsPerPage + word;
        if (kind == 0) begin
          flip_buffer_bit(address, $urandom_range(BufWordW - 1));
          expected_corrected++;
        end else if (kind == 1) begin
          flip_buffer_bit(address, BufWordW + $urandom_range(WordCheckW - 1));
          expected_corrected++;
        end else if (kind == 2) begin
          flip_buffer_bit(address, 2 * $urandom_range(HalfWordW - 1));
          flip_buffer_bit(address, 2 * $urandom_range(HalfWordW - 1) + 1);
          expected_corrected += 2;
        end else begin
          automatic int codeword = $urandom_range(1);
          automatic int first = $urandom_range(HalfWordW - 1);
          automatic int second = (first + 1 + $urandom_range(HalfWordW - 2)) % HalfWordW;
          for (int i = 0; i < 2; i++) begin
            automatic int column = 2 * ((i == 0) ? first : second) + codeword;
            automatic int lane = 4 * word + column / UpW;
            flip_buffer_bit(address, column);
            if (!f.lane_xor.exists(lane)) f.lane_xor[lane] = '0;
            f.lane_xor[lane][column%UpW] = ~f.lane_xor[lane][column%UpW];
          end
          for (int lane = 4 * word; lane < 4 * word + 4 && lane < f.total_words; lane++) begin
            f.corrupt_lane[lane] = 1'b1;
          end
          expected_uncorrectable++;
          expected_corrupted[f.chip]++;
        end
      end
      // Descriptor of a done fragment not yet asked for
      4, 5: begin
        int address;
        logic [DescStoredW-1:0] stored;
        // Clear the handle first, because Verilator keeps the previous call's fragment in
        // this automatic variable and the search below would then be skipped
        f = null;

        // Descriptors wait only a few cycles to be asked for, so we watch for one
        for (int tries = 0; tries < 400 && f == null; tries++) begin
          f = pick_untouched(done_pool, 0);
          if (f == null) @(negedge clk);
        end
        if (f == null || stop_traffic) return;
        address = f.entry * Chips + f.chip;
        if (!`GLD_DESC_MODEL.is_unread(address)) begin
          $error("frag %0d: descriptor %0d picked for a flip was already read", f.id, address);
          errors++;
          return;
        end
        stored = desc_stored(address);
        if (kind == 4) begin
          flip_desc_bit(address, $urandom_range(DescCodeW - 1));
          expected_corrected++;
        end else begin
          int first;
          int second;
          desc_flip_pair(first, second);
          f.desc_double = 1'b1;
          f.true_desc = gld_desc_t'(stored[DescDataW-1:0]);
          flip_desc_bit(address, first);
          flip_desc_bit(address, second);
          expected_uncorrectable++;
          expected_corrupted[f.chip]++;
          expect_fatal(ArrayDescriptor, address);
          expected_lost += ceil_div(int'(f.true_desc.words), PageLanes);
        end
      end
      // Link entry of a head page whose chain goes on
      6, 7: begin
        int first;
        int second;
        f = pick_untouched(read_pool, PageLanes + 1);
        if (f == null) return;
        first = $urandom_range(15);
        second = (first + 1 + $urandom_range(14)) % 16;
        `GLD_LINK_ARRAY[f.head][first] = ~`GLD_LINK_ARRAY[f.head][first];
        if (kind == 6) begin
          expected_corrected++;
        end else begin
          `GLD_LINK_ARRAY[f.head][second] = ~`GLD_LINK_ARRAY[f.head][second];
          break_after_head(f);
          expected_uncorrectable++;
          expect_fatal(ArrayLink, f.head);
          expected_lost += f.pages - 1;
        end
      end
      // Returned-page FIFO entry, the second in line, which is read after the next grant or two
      8, 9: begin
        int slot;
        int first;
        int second;
        if (u_dut.u_page_alloc.queue.count < 3) return;
        slot = (int'(u_dut.u_page_alloc.queue.read_pointer) + 1) % Pages;
        first = $urandom_range(13);
        second = (first + 1 + $urandom_range(12)) % 14;
        `GLD_FREE_ARRAY[slot][first] = ~`GLD_FREE_ARRAY[slot][first];
        if (kind == 9) begin
          `GLD_FREE_ARRAY[slot][second] = ~`GLD_FREE_ARRAY[slot][second];
          expect_fatal(ArrayFifo, slot);
        end
        // A rebuild may clear the FIFO before the entry is read, and then nothing is owed
        while (1) begin
          @(posedge clk);
          if (u_dut.u_page_alloc.rebuild || !rst_n) begin
            if (kind == 9) forget_fatal(ArrayFifo, slot);
            return;
          end
          if (u_dut.u_page_alloc.queue.fetch_inflight
              && int'(u_dut.u_page_alloc.queue.read_pointer) == (slot + 1) % Pages)
            break;
        end
        if (kind == 8) begin
          expected_corrected++;
        end else begin
          expected_uncorrectable++;
          expected_lost++;
        end
        injections[kind]++;
        return;
      end
      default: return;
    endcase
    f.ecc_touched = 1'b1;
    injections[kind]++;
  endtask

  // A flip of the check bits of the first word that the next fragment of chip 2 stores, through
  // the inject port
  task automatic directed_inject(bit codeword, bit double_flip, logic [2:0] check_bit);
    localparam int Chip = 2;
    Frag f;
    int quiet = 0;
    @(negedge clk);
    ecc_inject = '{armed: 1'b1, codeword: codeword, double_flip: double_flip, check_bit: check_bit};
    directed_records[Chip] = 30;
    wait (directed_frag[Chip] != null);
    f = directed_frag[Chip];
    directed_frag[Chip] = null;
    f.ecc_touched = 1'b1;
    if (double_flip) begin
      for (int lane = 0; lane < 4; lane++) f.corrupt_lane[lane] = 1'b1;
      expected_uncorrectable++;
      expected_corrupted[Chip]++;
    end else begin
      expected_corrected++;
    end
    @(posedge clk iff ecc_inject_taken);
    @(negedge clk);
    ecc_inject.armed = 1'b0;
    while (!f.desc_checked || live_frags[Chip] != 0 || quiet < 8) begin
      @(negedge clk);
      quiet = token_pending[Chip] ? 0 : quiet + 1;
    end
    $display("inject codeword %0d bit %0d %s: fragment of %0d words read back", codeword,
             check_bit, double_flip ? "double" : "single", f.total_words);
  endtask

  // Takes of the inject port, and the check bits the encoders give a buffer word
  longint inject_takes = 0;
  logic [HalfCheckW-1:0] check_column[HalfWordW];

  initial begin
    for (int i = 0; i < HalfWordW; i++) begin
      check_column[i] = HalfCheckW'(gld_secded_pkg::secded_column(HalfCheckW, i));
    end
  end

  always @(posedge clk) begin
    if (rst_n && ecc_inject_taken) inject_takes++;
  end

  function automatic logic [WordCheckW-1:0] encoded_check(logic [BufWordW-1:0] data);
    logic [1:0][HalfCheckW-1:0] check = '0;
    for (int half = 0; half < 2; half++) begin
      for (int i = 0; i < HalfWordW; i++) begin
        if (data[2*i+half]) check[half] ^= check_column[i];
      end
    end
    return check;
  endfunction

  function automatic logic [WordCheckW-1:0] stored_check(int address);
    return WordCheckW'(`GLD_CHECK_ARRAY[address/2] >> ((address % 2) * WordCheckW));
  endfunction

  function automatic logic [BufWordW-1:0] stored_data(int address);
    return {`GLD_DATA_SLICE(1)[address], `GLD_DATA_SLICE(0)[address]};
  endfunction

  // Stored check bits of the buffer words of a fragment of one page against the encoders', with
  // the flip expected in one word and none in the others
  function automatic void check_stored_flips(Frag f, int flipped_word,
                                             logic [WordCheckW-1:0] flip, string when);
    for (int word = 0; word < ceil_div(f.total_words, Lanes); word++) begin
      automatic int address = f.head * WordsPerPage + word;
      automatic logic [WordCheckW-1:0] expected = encoded_check(stored_data(address));
      if (word == flipped_word) expected ^= flip;
      if (stored_check(address) !== expected) begin
        $error("%s: fragment of %0d words, word %0d stored with check bits %h, expected %h", when,
               f.total_words, word, stored_check(address), expected);
        errors++;
      end
    end
  endfunction

  // Waits for a fragment's descriptor, then for its chip to have nothing left to read
  task automatic wait_read_back(Frag f, int chip);
    int quiet = 0;
    while (!f.desc_checked || live_frags[chip] != 0 || quiet < 8) begin
      @(negedge clk);
      quiet = token_pending[chip] ? 0 : quiet + 1;
    end
  endtask

  // Inject port flip against fragments whose last word is partial. The flip is armed with the
  // chips quiet, then a fragment of one to three words stores only its partial last word, which is
  // never read. The request must pass that word by with its true check bits and stay armed, and
  // the next fragment must take it in its first full word (word 0 of its head page), which a read
  // then decodes. With last_word set the flip is armed after the first full word of a fragment of
  // eight words instead, and goes into its last word, a flush that reaches its fourth lane.
  task automatic directed_inject_partial(int chip, int short_records, int long_records,
                                         bit last_word, bit codeword, bit double_flip,
                                         logic [2:0] check_bit);
    Frag short_frag;
    Frag long_frag;
    int flipped_word;
    int waited = 0;
    longint takes_before = inject_takes;
    longint corrected_before = seen_corrected;
    longint uncorrectable_before = seen_uncorrectable;
    longint corrupted_before = seen_corrupted[chip];
    logic [WordCheckW-1:0] flip = '0;
    flip[{codeword, check_bit}] = 1'b1;
    if (double_flip) flip[{codeword, check_bit + 3'd1}] = 1'b1;

    @(negedge clk);
    ecc_inject = '{armed: !last_word, codeword: codeword, double_flip: double_flip,
                   check_bit: check_bit};
    if (!last_word) begin
      directed_one_hit(chip, short_records, short_frag);
      wait_read_back(short_frag, chip);
      if (short_frag.total_words < 1 || short_frag.total_words > 3) begin
        $error("partial inject: short fragment of %0d records has %0d words", short_records,
               short_frag.total_words);
        errors++;
      end
      check_stored_flips(short_frag, -1, flip, "partial inject, short fragment");
      if (inject_takes != takes_before || seen_corrected != corrected_before
          || seen_uncorrectable != uncorrectable_before) begin
        $error("partial inject: fragment of %0d words took the flip (%0d takes, %0d corrected, %0d uncorrectable)",
               short_frag.total_words, inject_takes - takes_before,
               seen_corrected - corrected_before, seen_uncorrectable - uncorrectable_before);
        errors++;
      end
      directed_one_hit(chip, long_records, long_frag);
    end else begin
      // The request is written after the fragment's first write, and before its second
      directed_one_hit(chip, long_records, long_frag);
      @(posedge clk iff u_dut.buf_write_valid[chip] && u_dut.buf_write_ready[chip]);
      @(negedge clk);
      ecc_inject.armed = 1'b1;
    end

    // The flip's outcome, owed by the word it goes into
    flipped_word = last_word ? 1 : 0;
    long_frag.ecc_touched = 1'b1;
    if (double_flip) begin
      for (int lane = 4 * flipped_word; lane < 4 * flipped_word + 4; lane++) begin
        long_frag.corrupt_lane[lane] = 1'b1;
      end
      expected_uncorrectable++;
      expected_corrupted[chip]++;
    end else begin
      expected_corrected++;
    end
    while (inject_takes == takes_before && waited < 400) begin
      @(negedge clk);
      waited++;
    end
    @(negedge clk);
    ecc_inject.armed = 1'b0;
    wait_read_back(long_frag, chip);
    check_stored_flips(long_frag, flipped_word, flip, "partial inject, long fragment");
    if (inject_takes != takes_before + 1) begin
      $error("partial inject: %0d takes by the fragment of %0d words, expected one",
             inject_takes - takes_before, long_frag.total_words);
      errors++;
    end
    if (seen_corrected - corrected_before != longint'(!double_flip)
        || seen_uncorrectable - uncorrectable_before != longint'(double_flip)
        || seen_corrupted[chip] - corrupted_before != longint'(double_flip)) begin
      $error("partial inject: %0d corrected, %0d uncorrectable and %0d corrupted fragments after the %s flip, expected it once",
             seen_corrected - corrected_before, seen_uncorrectable - uncorrectable_before,
             seen_corrupted[chip] - corrupted_before, double_flip ? "double" : "single");
      errors++;
    end
    if (last_word) begin
      $display("partial inject codeword %0d bit %0d %s: armed after the first full word, taken by word %0d of a fragment of %0d words",
               codeword, check_bit, double_flip ? "double" : "single", flipped_word,
               long_frag.total_words);
    end else begin
      $display("partial inject codeword %0d bit %0d %s: passed a fragment of %0d words, taken by word %0d of a fragment of %0d words",
               codeword, check_bit, double_flip ? "double" : "single", short_frag.total_words,
               flipped_word, long_frag.total_words);
    end
  endtask

  // Random inject requests
  //
  // The model below drives ECC_INJECT as the register file does. A write replaces the request and
  // raises ecc_inject_written for the cycle after it. A take report with no write on its edge
  // clears ARMED, and the request counts as spent while that report is up, so a write on the edge
  // of a take arms a new flip with the written fields. The register is driven on the falling edge
  // after the rising edge it models, as the other drivers are.
  //
  // Each buffer write is checked once the take report of its edge is in. Its index in the
  // fragment, counted per writer, tells at the descriptor whether the word was full.
  function automatic logic [WordCheckW-1:0] inject_mask(gld_ecc_inject_t request);
    logic [WordCheckW-1:0] mask = '0;
    mask[{request.codeword, request.check_bit}] = 1'b1;
    if (request.double_flip) mask[{request.codeword, request.check_bit+3'd1}] = 1'b1;
    return mask;
  endfunction

  function automatic void inject_write_outcome(Frag f, int word, int address, bit armed,
                                               gld_ecc_inject_t request, longint id, bit took);
    logic [WordCheckW-1:0] flip;
    flip = stored_check(address) ^ encoded_check(stored_data(address));
    if (!took) begin
      if (flip != '0) begin
        $error("inject: cycle %0d: frag %0d word %0d stored at %0d with check bits %h off the encoders' and no take",
               cycle, f.id, word, address, flip);
        errors++;
      end
      if (armed) begin
        f.inject_passed_word.push_back(word);
        passed_words[address] = 1'b1;
      end
      return;
    end

    if (!armed) begin
      $error("inject: cycle %0d: frag %0d word %0d took a flip with no request armed", cycle,
             f.id, word);
      errors++;
    end
    if (request_taken.exists(id)) begin
      $error("inject: cycle %0d: request %0d taken a second time, by frag %0d word %0d", cycle,
             id, f.id, word);
      errors++;
    end
    request_taken[id] = 1'b1;
    if (flip != inject_mask(request)) begin
      $error("inject: cycle %0d: frag %0d word %0d stored with check bits %h off the encoders', request %0d asks for %h",
             cycle, f.id, word, flip, id, inject_mask(request));
      errors++;
    end

    // The outcome the specification gives when the word is read
    take_cycle[address] = cycle;
    f.inject_taken_word.push_back(word);
    f.ecc_touched = 1'b1;
    if (request.double_flip) begin
      for (int lane = 4 * word; lane < 4 * word + 4; lane++) f.corrupt_lane[lane] = 1'b1;
      if (!f.inject_corrupted) expected_corrupted[f.chip]++;
      f.inject_corrupted = 1'b1;
      expected_uncorrectable++;
      random_takes[1]++;
    end else begin
      expected_corrected++;
      random_takes[0]++;
    end
  endfunction

  // Takes and passes of a fragment's buffer words against its length. A partial last word, of one
  // to three lanes, is never read, so it must pass an armed request by, and every full word stored
  // while armed must take it.
  function automatic void check_inject_words(Frag f);
    int full_words = f.total_words / Lanes;
    bit flushed = (kept_bits(f, f.kept) % BufWordW) != 0 && (f.total_words % Lanes) == 0;
    if (f.stored_words != ceil_div(f.total_words, Lanes)) begin
      $error("inject: frag %0d chip %0d: %0d buffer words stored for %0d payload words", f.id,
             f.chip, f.stored_words, f.total_words);
      errors++;
    end
    foreach (f.inject_taken_word[i]) begin
      if (f.inject_taken_word[i] >= full_words) begin
        $error("inject: frag %0d chip %0d: flip taken by word %0d, a partial last word of %0d lanes",
               f.id, f.chip, f.inject_taken_word[i], f.total_words % Lanes);
        errors++;
      end else if (flushed && f.inject_taken_word[i] == full_words - 1) begin
        flush_takes++;
      end
    end
    foreach (f.inject_passed_word[i]) begin
      if (f.inject_passed_word[i] < full_words) begin
        $error("inject: frag %0d chip %0d: full word %0d of %0d stored while armed without a take",
               f.id, f.chip, f.inject_passed_word[i], f.stored_words);
        errors++;
      end else begin
        partial_passes++;
      end
    end
  endfunction

  task automatic inject_register();
    int gap;
    bit write_due;
    gld_ecc_inject_t next_request;
    bit taken_before;
    bit written_before;
    bit armed;
    gld_ecc_inject_t request;
    longint id;
    int address;
    int word;
    Frag f;
    gap = $urandom_range(1, 2 * inject_every - 1);
    write_due = 1'b0;
    next_request = '0;
    forever begin
      // Request and buffer access on the rising edge
      @(posedge clk);
      taken_before = ecc_inject_taken;
      written_before = ecc_inject_written;
      armed = ecc_inject.armed && !(taken_before && !written_before);
      request = ecc_inject;
      id = request_id;
      address = int'(u_dut.ram_address);
      f = null;
      word = -1;
      if (u_dut.ram_enable && !u_dut.ram_write) begin
        if (passed_words.exists(address)) begin
          $error("inject: cycle %0d: word %0d, stored while armed without a take, is read", cycle,
                 address);
          errors++;
        end
        if (take_cycle.exists(address)) begin
          takes_read++;
          take_cycle.delete(address);
        end
      end
      for (int c = 0; c < Chips; c++) begin
        if (u_dut.buf_write_valid[c] && u_dut.buf_write_ready[c]) begin
          for (int i = 0; i < wait_done[c].size(); i++) begin
            if (wait_done[c][i].entry == int'(writer_entry[c])) f = wait_done[c][i];
          end
          if (f == null) begin
            $error("inject: cycle %0d: writer %0d stores word %0d with no fragment open", cycle, c,
                   address);
            errors++;
          end else begin
            word = f.stored_words;
            f.stored_words++;
          end
        end
      end
      if (u_dut.ram_enable && u_dut.ram_write) begin
        if (take_cycle.exists(address)) begin
          $error("inject: cycle %0d: word %0d, which took a flip on cycle %0d, written again before a read",
                 cycle, address, take_cycle[address]);
          errors++;
          take_cycle.delete(address);
        end
        passed_words.delete(address);
      end

      // Take report of that write, then the register on the same edge
      @(negedge clk);
      if (f != null) begin
        inject_write_outcome(f, word, address, armed, request, id, ecc_inject_taken);
      end else if (ecc_inject_taken) begin
        $error("inject: cycle %0d: take reported with no buffer write", cycle);
        errors++;
      end
      if (write_due) begin
        if (ecc_inject_taken) writes_on_take_edge++;
        if (taken_before && !written_before) writes_after_take_edge++;
        if (armed && !ecc_inject_taken && !next_request.armed) armed_cancels++;
        ecc_inject = next_request;
        ecc_inject_written = 1'b1;
        request_id++;
      end else begin
        if (taken_before && !written_before) ecc_inject.armed = 1'b0;
        ecc_inject_written = 1'b0;
      end

      // The write on the next edge, at random or aimed at a take's edge or the edge after it
      #1ns;
      write_due = 1'b0;
      if (!stop_traffic) begin
        gap--;
        if (u_dut.inject_take || (ecc_inject_taken && !ecc_inject_written)) begin
          write_due = ($urandom_range(99) < inject_aim_percent);
        end
        if (gap <= 0) write_due = 1'b1;
        if (write_due) begin
          gap = $urandom_range(1, 2 * inject_every - 1);
          next_request.armed = ($urandom_range(99) >= inject_cancel_percent);
          next_request.codeword = 1'($urandom_range(1));
          next_request.check_bit = 3'($urandom_range(7));
          next_request.double_flip = ($urandom_range(99) < inject_double_percent);
          request_writes++;
          if (!next_request.armed) request_cancels++;
        end
      end
    end
  endtask

  function automatic void check_inject_end();
    $display("inject: %0d requests written, %0d of them cancels (%0d of an armed request), %0d on a take's edge, %0d on the edge after",
             request_writes, request_cancels, armed_cancels, writes_on_take_edge,
             writes_after_take_edge);
    $display("inject: %0d single and %0d double takes, %0d read, %0d on a flush that reached its fourth lane, %0d partial last words passed by",
             random_takes[0], random_takes[1], takes_read, flush_takes, partial_passes);
    if (take_cycle.num() != 0) begin
      foreach (take_cycle[address]) begin
        $display("inject: word %0d took a flip on cycle %0d and was never read", address,
                 take_cycle[address]);
      end
      $error("inject: %0d takes never read", take_cycle.num());
      errors++;
    end
    if (random_takes[0] == 0 || random_takes[1] == 0 || armed_cancels == 0
        || writes_on_take_edge == 0 || writes_after_take_edge == 0 || flush_takes == 0
        || partial_passes == 0) begin
      $error("inject: the run missed a case that it must cover");
      errors++;
    end
  endfunction

  // A rebuild asked for at idle with nothing lost
  task automatic directed_reclaim();
    longint rebuilds_before = seen_rebuilds;
    repeat (10) @(negedge clk);
    reclaim = 1'b1;
    // The registers clear the request on the edge after the rebuild's report
    fork
      begin
        @(posedge clk iff ecc_report.rebuild);
        reclaim <= 1'b0;
      end
      repeat (20) @(negedge clk);
    join
    if (seen_rebuilds != rebuilds_before + 1) begin
      $error("reclaim at idle: %0d rebuilds, expected one", seen_rebuilds - rebuilds_before);
      errors++;
    end
    expected_rebuilds++;
    if (used_pages != '0 || u_dut.u_page_alloc.free_pages != PageCountW'(Pages)) begin
      $error("after reclaim: %0d pages used, %0d free", used_pages, u_dut.u_page_alloc.free_pages);
      errors++;
    end
  endtask

  // Two flips in the descriptor of a done fragment that is not read yet, and the pages of the
  // chain that the lost descriptor strands
  task automatic flip_desc_double(Frag f, output int pages);
    int address = f.entry * Chips + f.chip;
    logic [DescStoredW-1:0] stored = desc_stored(address);
    int first;
    int second;
    desc_flip_pair(first, second);
    f.ecc_touched = 1'b1;
    f.desc_double = 1'b1;
    f.true_desc = gld_desc_t'(stored[DescDataW-1:0]);
    flip_desc_bit(address, first);
    flip_desc_bit(address, second);
    pages = ceil_div(int'(f.true_desc.words), PageLanes);
    expected_uncorrectable++;
    expected_corrupted[f.chip]++;
    expect_fatal(ArrayDescriptor, address);
    expected_lost += pages;
  endtask

  // A chain of the chip stranded by a double error in its descriptor, and the chip's spare handed
  // back after an empty fragment. The descriptor read starts delay cycles after that fragment's
  // header, and a sweep of the delay brings the strand onto the edge of the spare's return.
  task automatic directed_strand_race(int chip, int delay);
    Frag chain;
    Frag empty;
    int pages;
    int waited = 0;
    longint rebuilds_before = seen_rebuilds;
    desc_hold = 1'b1;

    // Stored chain, then two flips in its descriptor
    directed_records[chip] = 40;
    wait (directed_frag[chip] != null);
    chain = directed_frag[chip];
    directed_frag[chip] = null;
    wait (chain.done_seen);
    repeat (2) @(negedge clk);
    flip_desc_double(chain, pages);
    if (pages < 2) begin
      $error("strand race on chip %0d: the chain kept %0d pages, expected two or more", chip,
             pages);
      errors++;
    end

    // Empty fragment, whose spare goes back at its trailer
    directed_trailer_gap[chip] = 8;
    directed_records[chip] = 0;
    wait (directed_frag[chip] != null);
    empty = directed_frag[chip];
    directed_frag[chip] = null;
    directed_trailer_gap[chip] = 0;
    race_chip = chip;
    race_max_lost = 0;
    race_watch = 1'b1;
    while (empty.header_cycle == 0) @(posedge clk);
    while (cycle < empty.header_cycle + delay) @(posedge clk);
    desc_pick = chain;

    // The stranded charge is lost until the rebuild at idle, and no more than it
    while (seen_rebuilds == rebuilds_before && waited < 2000) begin
      @(negedge clk);
      waited++;
    end
    repeat (4) @(negedge clk);
    race_watch = 1'b0;
    desc_hold = 1'b0;
    if (seen_rebuilds == rebuilds_before) begin
      $error("strand race on chip %0d, delay %0d: no rebuild", chip, delay);
      errors++;
    end
    if (race_max_lost != pages) begin
      $error("strand race on chip %0d, delay %0d: %0d pages lost at most, expected %0d", chip,
             delay, race_max_lost, pages);
      errors++;
    end
    if (used_pages != '0 || u_dut.u_page_alloc.free_pages != PageCountW'(Pages)) begin
      $error("after strand race on chip %0d: %0d pages used, %0d free", chip, used_pages,
             u_dut.u_page_alloc.free_pages);
      errors++;
    end
    while (live_frags[chip] != 0) @(negedge clk);
  endtask

  // A chain of one chip stranded by a double error in its descriptor, and a fragment of another
  // chip whose header comes delay cycles after that descriptor read is asked for. A sweep of the
  // delay brings the new fragment's first page request onto the edge that asks for the rebuild.
  task automatic directed_rebuild_race(int lost_chip, int chip, int delay);
    Frag chain;
    Frag late;
    int pages;
    int waited = 0;
    longint rebuilds_before = seen_rebuilds;
    desc_hold = 1'b1;

    // Stored chain, then two flips in its descriptor
    directed_records[lost_chip] = 30;
    wait (directed_frag[lost_chip] != null);
    chain = directed_frag[lost_chip];
    directed_frag[lost_chip] = null;
    wait (chain.done_seen);
    repeat (2) @(negedge clk);
    flip_desc_double(chain, pages);

    // Descriptor read, then the other chip's fragment, long enough to need more pages
    rebuild_chip = chip;
    rebuild_watch = 1'b1;
    @(negedge clk);
    desc_pick = chain;
    repeat (delay) @(negedge clk);
    directed_records[chip] = 40;
    wait (directed_frag[chip] != null);
    late = directed_frag[chip];
    directed_frag[chip] = null;

    // A drain left running with the writer's page out holds its next grant for ever
    while (!late.done_seen && waited < 2000) begin
      @(negedge clk);
      waited++;
    end
    if (!late.done_seen) begin
      $fatal(1, "rebuild race on chip %0d, delay %0d: fragment not done after %0d cycles", chip,
             delay, waited);
    end

    // Its descriptor is read now, and the rebuild follows at idle
    desc_hold = 1'b0;
    waited = 0;
    while ((seen_rebuilds == rebuilds_before || live_frags[chip] != 0) && waited < 2000) begin
      @(negedge clk);
      waited++;
    end
    repeat (4) @(negedge clk);
    rebuild_watch = 1'b0;
    if (seen_rebuilds != rebuilds_before + 1) begin
      $error("rebuild race on chip %0d, delay %0d: %0d rebuilds, expected one", chip, delay,
             seen_rebuilds - rebuilds_before);
      errors++;
    end
    if (live_frags[chip] != 0 || late.kept != 40 || late.accepted != 40) begin
      $error("rebuild race on chip %0d, delay %0d: %0d of %0d records kept, %0d fragments left",
             chip, delay, late.kept, late.accepted, live_frags[chip]);
      errors++;
    end
    if (used_pages != '0 || u_dut.u_page_alloc.free_pages != PageCountW'(Pages)) begin
      $error("after rebuild race on chip %0d: %0d pages used, %0d free", chip, used_pages,
             u_dut.u_page_alloc.free_pages);
      errors++;
    end
  endtask

  // A chain of the chip read with a double error in one of its first words, and the descriptor of
  // another fragment of the chip answered corrupt on the edge of the reader's mark. An idle reader
  // with the writers quiet reads word k of the chain k + 1 edges after it takes the command and
  // marks it two edges later, and a descriptor is answered two edges after its request.
  task automatic directed_ecc_collide(int chip);
    localparam int CommandToWord = 1;
    localparam int WordToMark = 2;
    localparam int RequestToResponse = 2;
    Frag chain;
    Frag lost;
    int word = -1;
    int pages;
    longint command_cycle;
    longint mark_cycle;
    longint corrupted_before = seen_corrupted[chip];
    longint edges_before = double_mark_edges[chip];
    desc_hold = 1'b1;
    hold_reads = 1'b1;

    // Chain with a double error, its descriptor read
    directed_records[chip] = 30;
    wait (directed_frag[chip] != null);
    chain = directed_frag[chip];
    directed_frag[chip] = null;
    wait (chain.done_seen);
    @(negedge clk);
    desc_pick = chain;
    wait (chain.desc_checked);
    inject_one(3);
    foreach (chain.corrupt_lane[lane]) begin
      if (word < 0) word = lane / 4;
    end
    if (!chain.ecc_touched || word < 0) begin
      $fatal(1, "ecc collide on chip %0d: no buffer word of the chain was flipped", chip);
    end

    // Second fragment, its descriptor flipped and not read yet
    directed_records[chip] = 12;
    wait (directed_frag[chip] != null);
    lost = directed_frag[chip];
    directed_frag[chip] = null;
    wait (lost.done_seen);
    repeat (2) @(negedge clk);
    flip_desc_double(lost, pages);

    // The scheduler drives desc_pick on the next negedge, so we set it one edge before the request
    @(negedge clk);
    command_pick[0] = chain;
    @(posedge clk iff (read_cmd_valid[0] && read_cmd_ready[0]));
    command_cycle = cycle;
    mark_cycle = command_cycle + CommandToWord + word + WordToMark;
    repeat (CommandToWord + word + WordToMark - RequestToResponse - 1) @(posedge clk);
    desc_pick = lost;
    hold_reads = 1'b0;

    // Both fragments booked and read back
    while (!lost.desc_checked || live_frags[chip] != 0) @(negedge clk);
    repeat (4) @(negedge clk);
    desc_hold = 1'b0;
    $display("ecc collide on chip %0d: word %0d of %0d read with a double error, command at cycle %0d, both marks at cycle %0d",
             chip, word, ceil_div(chain.total_words, 4), command_cycle, last_double_mark[chip]);
    if (double_mark_edges[chip] != edges_before + 1) begin
      $error("ecc collide on chip %0d: %0d edges with both marks, expected one at cycle %0d (reader mark at %0d, corrupt descriptor at %0d)",
             chip, double_mark_edges[chip] - edges_before, mark_cycle, last_reader_mark[chip],
             last_corrupt_desc[chip]);
      errors++;
    end
    if (seen_corrupted[chip] != corrupted_before + 2) begin
      $error("ecc collide on chip %0d: %0d corrupted fragments counted, expected two", chip,
             seen_corrupted[chip] - corrupted_before);
      errors++;
    end
  endtask

  // Two chains of chips 0 and 1 read on the two readers, their commands skewed so that both last
  // pages are fetched within a cycle or two. One word is fetched a cycle, so the two chains end
  // on adjacent edges at the closest. Empty fragments of chips 2 and 3 hand their spares back gap
  // cycles after their headers, and a sweep of the gap brings the returns onto the last pages,
  // which the allocator takes on the same edge. With loss, a chain of chip 3 is
  // stranded first, so pages are lost and the rebuild waits for idle.
  int pair_hits[2];
  int pair_held[2];
  bit pair_watch;
  bit pair_loss;
  bit pair_hit;
  bit pair_held_seen;
  longint pair_last_from[Readers];
  bit pair_last_before[Readers];
  int pair_max_lost;

  // Page accounting of the fatal errors on one edge, below
  bit meet_watch;
  bit meet_draining;
  int meet_free_and_lost;
  int meet_max_lost;

  always @(posedge clk) begin
    if (rst_n && meet_watch) begin
      automatic int charged = 0;
      automatic int lost = int'(u_dut.u_page_alloc.lost_pages);
      for (int c = 0; c < Chips; c++) charged += int'(u_dut.u_page_alloc.quota[c].charged);
      if (int'(u_dut.u_page_alloc.free_pages) + charged + lost != Pages) begin
        $error("fatal errors on one edge: %0d free, %0d charged and %0d lost pages at cycle %0d",
               u_dut.u_page_alloc.free_pages, charged, lost, cycle);
        errors++;
      end
      // The rebuild drains the prefetched pages through the lost count, which the port shows an
      // edge later, so we stop there and take the free and lost pages as the drain starts
      if (u_dut.u_page_alloc.loss.draining && !meet_draining) begin
        meet_free_and_lost = int'(u_dut.u_page_alloc.free_pages) + lost;
      end
      if (!u_dut.u_page_alloc.loss.draining && !meet_draining
          && int'(ecc_report.pages_lost) > meet_max_lost) begin
        meet_max_lost = int'(ecc_report.pages_lost);
      end
      meet_draining = u_dut.u_page_alloc.loss.draining;
    end
    if (rst_n && pair_watch) begin
      automatic int charged = 0;
      automatic int lost = int'(u_dut.u_page_alloc.lost_pages);
      for (int c = 0; c < Chips; c++) charged += int'(u_dut.u_page_alloc.quota[c].charged);
      if (int'(u_dut.u_page_alloc.free_pages) + charged + lost != Pages) begin
        $error("chain pair: %0d free, %0d charged and %0d lost pages",
               u_dut.u_page_alloc.free_pages, charged, lost);
        errors++;
      end
      if (!u_dut.u_page_alloc.loss.draining && lost > pair_max_lost) pair_max_lost = lost;
      for (int u = 0; u < Readers; u++) begin
        automatic bit last_now = u_dut.reader_release_valid[u] && u_dut.reader_release_page[u].last;
        if (last_now && !pair_last_before[u]) pair_last_from[u] = cycle;
        pair_last_before[u] = last_now;
      end
      if (pair_last_from[0] != 0 && pair_last_from[1] != 0
          && pair_last_from[0] - pair_last_from[1] <= 1 && pair_last_from[1] - pair_last_from[0] <= 1)
      begin
        pair_hit = 1'b1;
      end
      if (u_dut.release_valid && u_dut.release_page.last && u_dut.spare_return_valid != '0) begin
        pair_held_seen = 1'b1;
      end
    end
  end

  // Fatal errors that meet on one edge. Each step flips two of a link entry, a descriptor and a
  // FIFO entry and starts their reads offset cycles apart: the read command of a chain whose head
  // page has the flipped link entry, the descriptor read of a fragment on another chip, and a
  // fragment of chip 3 whose page grants fetch the flipped FIFO entry. A sweep of the offset brings
  // the two decodes onto one edge, where only the first in the order descriptor, link table, FIFO
  // is reported. No buffer word is flipped, so the uncorrectable count of the edge tells a link
  // entry beaten by a descriptor.
  localparam int MeetChain = 0;
  localparam int MeetDescriptor = 1;
  localparam int MeetFifo = 3;
  localparam int MeetFiller = 2;
  localparam int MeetOffsets = 12;

  longint meet_steps[4];
  longint meet_hits[4];

  // Pages that were never used are granted ahead of the returned-page FIFO, so chains of chip 2
  // are stored and read until one leaves the FIFO no fuller. A stored fragment of chip 2 then
  // keeps the buffer from going idle, so that no rebuild brings the unused pages back, and the
  // FIFO steps lose their pages without a rebuild until it is read.
  Frag meet_blocker;

  task automatic use_up_fresh_pages();
    bit fetched = 1'b0;
    int fillers = 0;
    desc_hold = 1'b1;
    hold_reads = 1'b1;
    while (!fetched) begin
      automatic Frag filler;
      automatic int queued = int'(u_dut.u_page_alloc.queue.count);
      if (++fillers > 400) $fatal(1, "fatal errors on one edge: no grant took a returned page");
      directed_records[MeetFiller] = 40;
      wait (directed_frag[MeetFiller] != null);
      filler = directed_frag[MeetFiller];
      directed_frag[MeetFiller] = null;
      wait (filler.done_seen);
      @(negedge clk);
      desc_pick = filler;
      wait (filler.desc_checked);
      @(negedge clk);
      command_pick[0] = filler;
      while (live_frags[MeetFiller] != 0) @(negedge clk);
      repeat (4) @(negedge clk);
      fetched = int'(u_dut.u_page_alloc.queue.count) <= queued;
    end
    $display("fatal errors on one edge: %0d chains of chip 2 before a grant took a returned page",
             fillers);
    directed_records[MeetFiller] = 10;
    wait (directed_frag[MeetFiller] != null);
    meet_blocker = directed_frag[MeetFiller];
    directed_frag[MeetFiller] = null;
    wait (meet_blocker.done_seen);
    desc_hold = 1'b0;
    hold_reads = 1'b0;
  endtask

  // The stored fragment read at last, and the rebuild of every lost page
  task automatic release_blocker();
    longint rebuilds_before = seen_rebuilds;
    int waited = 0;
    desc_hold = 1'b1;
    meet_free_and_lost = -1;
    meet_draining = 1'b0;
    meet_watch = 1'b1;
    @(negedge clk);
    desc_pick = meet_blocker;
    wait (meet_blocker.desc_checked);
    @(negedge clk);
    command_pick[0] = meet_blocker;
    while ((live_frags[MeetFiller] != 0 || seen_rebuilds == rebuilds_before) && waited < 4000) begin
      @(negedge clk);
      waited++;
    end
    repeat (8) @(negedge clk);
    meet_watch = 1'b0;
    desc_hold = 1'b0;
    if (seen_rebuilds != rebuilds_before + 1 || meet_free_and_lost != Pages) begin
      $error("fatal errors on one edge, after the FIFO steps: %0d rebuilds, %0d free and lost pages before it",
             seen_rebuilds - rebuilds_before, meet_free_and_lost);
      errors++;
    end
    if (used_pages != '0 || u_dut.u_page_alloc.free_pages != PageCountW'(Pages)
        || ecc_report.pages_lost != '0) begin
      $error("fatal errors on one edge, after the FIFO steps: %0d pages used, %0d free, %0d lost",
             used_pages, u_dut.u_page_alloc.free_pages, ecc_report.pages_lost);
      errors++;
    end
  endtask

  // Meeting kinds, as counted in fatal_meetings: 0 descriptor and link, 1 descriptor and FIFO,
  // 2 link and FIFO, 3 all three. The first of a kind's arrays starts at once and the last offset
  // cycles later, before it when offset is negative. In the all-three kind the descriptor starts
  // one edge after the chain's command, because a broken link is reported three edges after the
  // command and a descriptor two edges after its request.
  task automatic directed_same_edge(int kind, int offset, int reader);
    Frag chain = null;
    Frag lost = null;
    Frag grabber = null;
    int slot = -1;
    int desc_pages = 0;
    int expect_lost = 0;
    int doubles = 0;
    int waited = 0;
    int first;
    int second;
    int start_at[3];
    int earliest;
    int latest;
    bit use_desc = (kind != 2);
    bit use_link = (kind != 1);
    bit use_fifo = (kind != 0);
    bit met[4];
    bit link_beaten;
    bit fifo_beaten;
    longint rebuilds_before = seen_rebuilds;
    int lost_before = int'(ecc_report.pages_lost);
    longint uncorrectable_before = seen_uncorrectable;
    longint corrupted_before[Chips];
    longint reports_before[3];
    longint meetings_before[4];
    longint corrupt_words_before = corrupt_words_checked;
    longint corrupt_desc_before = last_corrupt_desc[MeetDescriptor];
    for (int c = 0; c < Chips; c++) corrupted_before[c] = seen_corrupted[c];
    for (int a = 0; a < 3; a++) reports_before[a] = fatal_reports[a];
    for (int m = 0; m < 4; m++) meetings_before[m] = fatal_meetings[m];
    desc_hold = 1'b1;
    hold_reads = 1'b1;
    meet_max_lost = 0;
    meet_free_and_lost = -1;
    meet_draining = 1'b0;
    reader_ready_percent[0] = 100;
    reader_ready_percent[1] = 100;

    // Chain of two pages or more, its descriptor read, two flips in its head page's link entry
    if (use_link) begin
      directed_records[MeetChain] = 40;
      wait (directed_frag[MeetChain] != null);
      chain = directed_frag[MeetChain];
      directed_frag[MeetChain] = null;
      wait (chain.done_seen);
      @(negedge clk);
      desc_pick = chain;
      wait (chain.desc_checked);
      if (chain.pages < 2) $fatal(1, "fatal errors on one edge: chain of %0d pages", chain.pages);
      first = $urandom_range(15);
      second = (first + 1 + $urandom_range(14)) % 16;
      `GLD_LINK_ARRAY[chain.head][first] = ~`GLD_LINK_ARRAY[chain.head][first];
      `GLD_LINK_ARRAY[chain.head][second] = ~`GLD_LINK_ARRAY[chain.head][second];
      chain.ecc_touched = 1'b1;
      break_after_head(chain);
      expected_uncorrectable++;
      expect_fatal(ArrayLink, chain.head);
      expected_lost += chain.pages - 1;
      expect_lost += chain.pages - 1;
      doubles++;
    end

    // Stored fragment of another chip, its descriptor flipped and not read yet
    if (use_desc) begin
      directed_records[MeetDescriptor] = 20;
      wait (directed_frag[MeetDescriptor] != null);
      lost = directed_frag[MeetDescriptor];
      directed_frag[MeetDescriptor] = null;
      wait (lost.done_seen);
      repeat (2) @(negedge clk);
      flip_desc_double(lost, desc_pages);
      expect_lost += desc_pages;
      doubles++;
    end

    // The FIFO entry after the next, which the grants of chip 3's fragment fetch
    if (use_fifo) begin
      if (u_dut.u_page_alloc.queue.count < 3) begin
        $fatal(1, "fatal errors on one edge: %0d pages in the returned-page FIFO",
               u_dut.u_page_alloc.queue.count);
      end
      @(negedge clk);
      slot = (int'(u_dut.u_page_alloc.queue.read_pointer) + 1) % Pages;
      first = $urandom_range(13);
      second = (first + 1 + $urandom_range(12)) % 14;
      `GLD_FREE_ARRAY[slot][first] = ~`GLD_FREE_ARRAY[slot][first];
      `GLD_FREE_ARRAY[slot][second] = ~`GLD_FREE_ARRAY[slot][second];
      expect_fatal(ArrayFifo, slot);
      expected_uncorrectable++;
      expected_lost++;
      expect_lost++;
      doubles++;
    end

    // The starts, each on its falling edge
    start_at = '{default: -1};
    case (kind)
      0: start_at = '{0, offset, -1};
      1: start_at = '{0, -1, offset};
      2: start_at = '{-1, 0, offset};
      default: start_at = '{1, 0, offset};
    endcase
    earliest = (offset < 0) ? offset : 0;
    latest = (offset > 0) ? offset : 0;
    if (start_at[ArrayDescriptor] > latest) latest = start_at[ArrayDescriptor];
    meet_watch = 1'b1;
    @(negedge clk);
    for (int t = earliest; t <= latest; t++) begin
      if (t != earliest) @(negedge clk);
      if (use_desc && start_at[ArrayDescriptor] == t) desc_pick = lost;
      if (use_link && start_at[ArrayLink] == t) command_pick[reader] = chain;
      if (use_fifo && start_at[ArrayFifo] == t) directed_records[MeetFifo] = 40;
    end
    if (use_fifo) begin
      wait (directed_frag[MeetFifo] != null);
      grabber = directed_frag[MeetFifo];
      directed_frag[MeetFifo] = null;
    end

    // Everything read back, and the rebuild at idle unless the FIFO steps hold it off
    while ((use_link && live_frags[MeetChain] != 0) || (use_desc && !lost.desc_checked)
           || (use_fifo && !grabber.done_seen)) begin
      @(negedge clk);
      if (++waited > 4000) $fatal(1, "fatal errors on one edge: step not done");
    end
    if (use_fifo) begin
      @(negedge clk);
      desc_pick = grabber;
      wait (grabber.desc_checked);
      @(negedge clk);
      command_pick[reader] = grabber;
      while (live_frags[MeetFifo] != 0) @(negedge clk);
    end
    while (!use_fifo && seen_rebuilds == rebuilds_before && waited < 4000) begin
      @(negedge clk);
      waited++;
    end
    repeat (8) @(negedge clk);
    meet_watch = 1'b0;
    settle_beaten_links();
    desc_hold = 1'b0;
    hold_reads = 1'b0;
    reader_ready_percent[0] = read_ready_percent;
    reader_ready_percent[1] = second_ready_percent;

    // Only the first in the order is reported where they met
    for (int m = 0; m < 4; m++) begin
      met[m] = (fatal_meetings[m] != meetings_before[m]);
      if (fatal_meetings[m] - meetings_before[m] > 1 || (met[m] && m != kind && !(kind == 3 && m == 0)))
      begin
        $error("fatal errors on one edge, kind %0d offset %0d: %0d meetings of kind %0d", kind,
               offset, fatal_meetings[m] - meetings_before[m], m);
        errors++;
      end
    end
    meet_steps[kind]++;
    if (met[kind]) meet_hits[kind]++;
    link_beaten = met[0] || met[3];
    fifo_beaten = met[1] || met[2] || met[3];
    for (int a = 0; a < 3; a++) begin
      automatic bit used = (a == 0) ? use_desc : (a == 1) ? use_link : use_fifo;
      automatic bit beaten = (a == 0) ? 1'b0 : (a == 1) ? link_beaten : fifo_beaten;
      automatic longint want = longint'(used && !beaten);
      if (fatal_reports[a] - reports_before[a] != want) begin
        $error("fatal errors on one edge, kind %0d offset %0d: array %0d reported %0d times, expected %0d",
               kind, offset, a, fatal_reports[a] - reports_before[a], want);
        errors++;
      end
    end

    // Counts, marks and pages
    if (seen_uncorrectable - uncorrectable_before != doubles) begin
      $error("fatal errors on one edge, kind %0d offset %0d: %0d uncorrectable codewords, expected %0d",
             kind, offset, seen_uncorrectable - uncorrectable_before, doubles);
      errors++;
    end
    for (int c = 0; c < Chips; c++) begin
      automatic longint want = ((c == MeetChain) && use_link && head_break_marks(chain) != 0)
          || ((c == MeetDescriptor) && use_desc);
      if (seen_corrupted[c] - corrupted_before[c] != want) begin
        $error("fatal errors on one edge, kind %0d offset %0d: chip %0d counted %0d corrupted fragments, expected %0d",
               kind, offset, c, seen_corrupted[c] - corrupted_before[c], want);
        errors++;
      end
    end
    if (use_link && corrupt_words_checked - corrupt_words_before != head_break_marks(chain)) begin
      $error("fatal errors on one edge, kind %0d offset %0d: %0d words marked corrupt, expected %0d",
             kind, offset, corrupt_words_checked - corrupt_words_before, head_break_marks(chain));
      errors++;
    end
    if (use_desc && last_corrupt_desc[MeetDescriptor] == corrupt_desc_before) begin
      $error("fatal errors on one edge, kind %0d offset %0d: descriptor not answered corrupt",
             kind, offset);
      errors++;
    end
    if (use_fifo) begin
      if (int'(ecc_report.pages_lost) - lost_before != expect_lost
          || seen_rebuilds != rebuilds_before) begin
        $error("fatal errors on one edge, kind %0d offset %0d: %0d more pages lost, expected %0d, and %0d rebuilds",
               kind, offset, int'(ecc_report.pages_lost) - lost_before, expect_lost,
               seen_rebuilds - rebuilds_before);
        errors++;
      end
      return;
    end
    if (meet_max_lost != expect_lost) begin
      $error("fatal errors on one edge, kind %0d offset %0d: %0d pages lost at most, expected %0d",
             kind, offset, meet_max_lost, expect_lost);
      errors++;
    end
    if (seen_rebuilds != rebuilds_before + 1 || meet_free_and_lost != Pages) begin
      $error("fatal errors on one edge, kind %0d offset %0d: %0d rebuilds, %0d free and lost pages before it",
             kind, offset, seen_rebuilds - rebuilds_before, meet_free_and_lost);
      errors++;
    end
    if (used_pages != '0 || u_dut.u_page_alloc.free_pages != PageCountW'(Pages)
        || ecc_report.pages_lost != '0) begin
      $error("after fatal errors on one edge, kind %0d offset %0d: %0d pages used, %0d free, %0d lost",
             kind, offset, used_pages, u_dut.u_page_alloc.free_pages, ecc_report.pages_lost);
      errors++;
    end
  endtask

  task automatic directed_chain_pair(bit with_loss, int offset, int gap);
    Frag lost_chain;
    Frag empty[2];
    Frag pair[2];
    int pages = 0;
    int waited = 0;
    int skew;
    int first;
    longint rebuilds_before = seen_rebuilds;
    desc_hold = 1'b1;
    hold_reads = 1'b1;
    pair_loss = with_loss;
    pair_hit = 1'b0;
    pair_held_seen = 1'b0;
    pair_last_from = '{0, 0};
    pair_last_before = '{0, 0};
    pair_max_lost = 0;

    // Clear the handles and test each one in the waits below. Under Verilator these arrays
    // outlive the call, and a wait condition is evaluated on every time step, also before the
    // call has filled them, which stopped the run on a null handle.
    pair = '{null, null};
    empty = '{null, null};

    // Chain to strand, its descriptor flipped twice
    if (with_loss) begin
      int address;
      int first;
      int second;
      logic [DescStoredW-1:0] stored;
      directed_records[3] = 40;
      wait (directed_frag[3] != null);
      lost_chain = directed_frag[3];
      directed_frag[3] = null;
      wait (lost_chain.done_seen);
      repeat (2) @(negedge clk);
      address = lost_chain.entry * Chips + lost_chain.chip;
      stored = desc_stored(address);
      desc_flip_pair(first, second);
      lost_chain.ecc_touched = 1'b1;
      lost_chain.desc_double = 1'b1;
      lost_chain.true_desc = gld_desc_t'(stored[DescDataW-1:0]);
      flip_desc_bit(address, first);
      flip_desc_bit(address, second);
      pages = ceil_div(int'(lost_chain.true_desc.words), PageLanes);
      expected_uncorrectable++;
      expected_corrupted[3]++;
      expect_fatal(ArrayDescriptor, address);
      expected_lost += pages;
    end

    // The pair, two pages or more each
    for (int u = 0; u < Readers; u++) begin
      directed_records[u] = 30;
      wait (directed_frag[u] != null);
      pair[u] = directed_frag[u];
      directed_frag[u] = null;
    end
    wait (pair[0] != null && pair[1] != null && pair[0].done_seen && pair[1].done_seen);
    for (int u = 0; u < Readers; u++) begin
      @(negedge clk);
      desc_pick = pair[u];
      wait (pair[u] != null && pair[u].desc_checked);
    end
    if (with_loss) begin
      @(negedge clk);
      desc_pick = lost_chain;
      wait (lost_chain.desc_checked);
      while (u_dut.u_page_alloc.lost_pages == '0 && waited < 100) begin
        @(negedge clk);
        waited++;
      end
      if (int'(u_dut.u_page_alloc.lost_pages) != pages) begin
        $error("chain pair: %0d pages lost before the reads, expected %0d",
               u_dut.u_page_alloc.lost_pages, pages);
        errors++;
      end
    end

    // Both reads with no backpressure, a word a cycle, so the longer chain starts earlier by
    // its extra words. The empty fragment starts with the first command.
    pair_watch = 1'b1;
    reader_ready_percent[0] = 100;
    reader_ready_percent[1] = 100;
    skew = (pair[0].words - pair[1].words) + offset;
    first = (skew < 0) ? 1 : 0;
    @(negedge clk);
    command_pick[first] = pair[first];
    for (int c = 2; c < Chips; c++) begin
      directed_trailer_gap[c] = gap;
      directed_records[c] = 0;
    end
    for (int c = 2; c < Chips; c++) begin
      wait (directed_frag[c] != null);
      empty[c-2] = directed_frag[c];
      directed_frag[c] = null;
      directed_trailer_gap[c] = 0;
    end
    repeat ((skew < 0) ? -skew : skew) @(negedge clk);
    command_pick[1-first] = pair[1-first];
    waited = 0;
    while ((live_frags[0] != 0 || live_frags[1] != 0 || !empty[0].done_seen
            || !empty[1].done_seen) && waited < 2000) begin
      @(negedge clk);
      waited++;
    end
    for (int c = 2; c < Chips; c++) begin
      @(negedge clk);
      desc_pick = empty[c-2];
      while (live_frags[c] != 0 && waited < 2000) begin
        @(negedge clk);
        waited++;
      end
    end
    if (with_loss) begin
      while (seen_rebuilds == rebuilds_before && waited < 2000) begin
        @(negedge clk);
        waited++;
      end
    end
    repeat (8) @(negedge clk);
    pair_watch = 1'b0;
    if (pair_hit) pair_hits[with_loss]++;
    if (pair_held_seen) pair_held[with_loss]++;
    desc_hold = 1'b0;
    hold_reads = 1'b0;
    reader_ready_percent[0] = read_ready_percent;
    reader_ready_percent[1] = second_ready_percent;

    if (live_frags[0] != 0 || live_frags[1] != 0) begin
      $error("chain pair, offset %0d: fragments not read back", offset);
      errors++;
    end
    if (seen_rebuilds != rebuilds_before + longint'(with_loss)) begin
      $error("chain pair, offset %0d, loss %0b: %0d rebuilds", offset, with_loss,
             seen_rebuilds - rebuilds_before);
      errors++;
    end
    if (pair_max_lost != pages) begin
      $error("chain pair, offset %0d: %0d pages lost at most, expected %0d", offset,
             pair_max_lost, pages);
      errors++;
    end
    if (used_pages != '0 || u_dut.u_page_alloc.free_pages != PageCountW'(Pages)
        || u_dut.u_page_alloc.lost_pages != '0) begin
      $error("after chain pair, offset %0d: %0d pages used, %0d free, %0d lost", offset,
             used_pages, u_dut.u_page_alloc.free_pages, u_dut.u_page_alloc.lost_pages);
      errors++;
    end
  endtask

  // A chain's head page whose link read loses the link port to the other reader. The rival reader
  // holds a full prefetch path, so the reader under test has the buffer port alone and can read
  // the head page's four words on consecutive cycles, the last one before the delayed decode is
  // in. The reader under test first reads a chain of its own, so that its walker was served last
  // and the rival wins when both walkers ask on one edge. The offset moves the rival's command
  // against the tested one. With broken set, the head page's link entry has a double error, so
  // the page freed before its decode must still end the chain. A tested chain of 18 words has no
  // full word past its head page, so nothing is marked, and one of 21 words has a full word of
  // fill.
  int head_delay_hits[2] = '{0, 0};
  localparam int HeadDelayRecords[2] = '{10, 12};

  task automatic directed_fragment(int chip, int records, output Frag f);
    record_hits[chip] = HitMapW;
    directed_records[chip] = records;
    wait (directed_frag[chip] != null);
    f = directed_frag[chip];
    directed_frag[chip] = null;
    record_hits[chip] = 0;
  endtask

  task automatic directed_head_delay(int reader, int offset, bit broken, int tested_records);
    localparam int HeadWords = 4;
    int rival = 1 - reader;
    Frag step[4];
    longint links_before;
    longint early_before;
    longint grants[$];
    longint taken_at;
    int waited = 0;
    desc_hold = 1'b1;
    hold_reads = 1'b1;
    step = '{null, null, null, null};

    // Blocker for the rival (one page of four full words), a warm-up chain and the tested chain
    // (two pages each), and the rival's chain (three pages)
    directed_fragment(0, 9, step[0]);
    directed_fragment(1, 12, step[1]);
    directed_fragment(2, tested_records, step[2]);
    directed_fragment(3, 24, step[3]);
    for (int i = 0; i < 4; i++) begin
      wait (step[i] != null && step[i].done_seen);
      @(negedge clk);
      desc_pick = step[i];
      wait (step[i] != null && step[i].desc_checked);
    end
    if (step[0].words != 16 || step[1].pages != 2 || step[2].pages != 2 || step[3].pages != 3) begin
      $error("head delay: fragments of %0d words and %0d, %0d and %0d pages", step[0].words,
             step[1].pages, step[2].pages, step[3].pages);
      errors++;
    end
    if (broken) begin
      automatic int first = $urandom_range(15);
      automatic int second = (first + 1 + $urandom_range(14)) % 16;
      `GLD_LINK_ARRAY[step[2].head][first] = ~`GLD_LINK_ARRAY[step[2].head][first];
      `GLD_LINK_ARRAY[step[2].head][second] = ~`GLD_LINK_ARRAY[step[2].head][second];
      step[2].ecc_touched = 1'b1;
      break_after_head(step[2]);
      expected_uncorrectable++;
      expect_fatal(ArrayLink, step[2].head);
      expected_lost += step[2].pages - 1;
    end

    reader_ready_percent[reader] = 100;
    reader_ready_percent[rival] = 0;
    @(negedge clk);
    command_pick[rival] = step[0];
    while ((reader_room[rival] || u_dut.gen_reader[0].u_reader.page_valid
            || u_dut.gen_reader[1].u_reader.page_valid) && waited < 200) begin
      @(negedge clk);
      waited++;
    end
    @(negedge clk);
    command_pick[reader] = step[1];
    while ((step[1].words != 0 || !u_dut.reader_idle_each[reader]) && waited < 400) begin
      @(negedge clk);
      waited++;
    end

    // Both commands leave their schedulers on the negedge after these picks, offset apart
    links_before = head_link_waits[reader];
    early_before = head_reads_undecided[reader];
    @(posedge clk);
    #1ns;
    if (offset <= 0) command_pick[reader] = step[2];
    if (offset < 0) repeat (-offset) @(posedge clk);
    #1ns;
    command_pick[rival] = step[3];
    if (offset > 0) repeat (offset) @(posedge clk);
    #1ns;
    if (offset > 0) command_pick[reader] = step[2];

    // Grants of the tested chain's head page
    while (!(read_cmd_valid[reader] && read_cmd_ready[reader] && command_frag[reader] == step[2])
           && waited < 600) begin
      @(posedge clk);
      waited++;
    end
    taken_at = cycle;
    while (grants.size() < HeadWords && waited < 600) begin
      @(posedge clk);
      waited++;
      if (u_dut.buf_read_grant[reader]) grants.push_back(cycle);
    end
    #1ns;
    if (head_link_waits[reader] != links_before) begin
      if (grants.size() != HeadWords || grants[HeadWords-1] - grants[0] != HeadWords - 1) begin
        $error("head delay, reader %0d, offset %0d, broken %0b: head page words read on cycles %p after the command on %0d",
               reader, offset, broken, grants, taken_at);
        errors++;
      end else if (head_reads_undecided[reader] != early_before) begin
        head_delay_hits[broken]++;
      end
    end

    reader_ready_percent[rival] = 100;
    while ((step[0].words != 0 || step[2].words != 0 || step[3].words != 0) && waited < 2000) begin
      @(negedge clk);
      waited++;
    end
    repeat (8) @(negedge clk);
    desc_hold = 1'b0;
    hold_reads = 1'b0;
    reader_ready_percent[0] = read_ready_percent;
    reader_ready_percent[1] = second_ready_percent;
    if (waited >= 2000 || live_frags[0] != 0 || live_frags[1] != 0 || live_frags[2] != 0
        || live_frags[3] != 0) begin
      $error("head delay, reader %0d, offset %0d, broken %0b: fragments not read back", reader,
             offset, broken);
      errors++;
    end
  endtask

  // Lone truncations against a full buffer port. Both readers read a backlog at full rate and
  // the other writers stream long fragments, so that every owner asks for its own slot. The
  // target writer takes records of eight hits and is cut at every phase of the frame and after
  // every delay up to SweepDelays.
  localparam int unsigned SweepDelays = 14;
  localparam int unsigned SweepRecords = 24;
  localparam int unsigned StreamRecords = 200;
  localparam int unsigned BacklogPages = 300;

  // A reader between two pages can leave a slot unused, which a trial then gains. Each writer's
  // sweep must therefore come within a cycle of the bound, and the four together must reach it.
  localparam int unsigned SweepSlack = 1;
  int sweep_at_bound = 0;

  task automatic directed_truncate_sweep(int target);
    int worst = 0;
    int worst_phase = -1;
    int worst_delay = -1;
    int trials = 0;
    int at_bound = 0;

    // Backlog from the other writers, written with the reads held, once the target is idle
    hold_reads = 1'b1;
    while (writer_active[target] || token_pending[target] || directed_records[target] >= 0) begin
      @(negedge clk);
    end
    for (int c = 0; c < Chips; c++) begin
      if (c != target) stream_records[c] = StreamRecords;
    end
    wait (int'(used_pages) >= BacklogPages);
    directed_frag[target] = null;

    reader_ready_percent[0] = 100;
    reader_ready_percent[1] = 100;
    hold_reads = 1'b0;
    repeat (200) @(negedge clk);

    record_hits[target] = HitMapW;
    for (int phase = 0; phase < FrameSlots; phase++) begin
      for (int delay = 1; delay <= SweepDelays; delay++) begin
        Frag f;
        int quiet = 0;
        int alone;

        // Header on a fixed slot of the frame, truncation order a fixed delay after it
        @(negedge clk);
        while (u_dut.u_arbiter.slot != 3'(phase)) @(negedge clk);
        #1ns directed_records[target] = SweepRecords;
        wait (directed_frag[target] != null);
        f = directed_frag[target];
        directed_frag[target] = null;
        @(negedge clk);
        while (f.header_cycle == 0 || cycle < f.header_cycle + delay) @(negedge clk);
        trunc_entry[target]   = EntryW'(f.entry);
        trunc_request[target] = 1'b1;
        wait (f.done_seen);
        while (quiet < 2) begin
          @(negedge clk);
          quiet = token_pending[target] ? 0 : quiet + 1;
        end

        if (f.close_kind != CloseTruncate) begin
          $error("truncation sweep, phase %0d, delay %0d: fragment closed by %s", phase, delay,
                 f.close_kind.name());
          errors++;
          continue;
        end
        trials++;
        alone = last_truncate_latency[target] - done_wait[target];
        if (alone == int'(TruncateBound)) at_bound++;
        if (alone > worst) begin
          worst = alone;
          worst_phase = phase;
          worst_delay = delay;
        end
      end
    end

    record_hits[target] = 0;
    @(negedge clk);
    #1ns;
    for (int c = 0; c < Chips; c++) begin
      stream_records[c] = 0;
      directed_records[c] = -1;
    end
    reader_ready_percent[0] = read_ready_percent;
    reader_ready_percent[1] = second_ready_percent;
    $display("truncation sweep on writer %0d: %0d trials, worst %0d cycles (phase %0d, delay %0d), %0d at the bound of %0d",
             target, trials, worst, worst_phase, worst_delay, at_bound, TruncateBound);
    sweep_at_bound += at_bound;
    if (worst < int'(TruncateBound) - int'(SweepSlack)) begin
      $error("truncation sweep: worst %0d cycles, more than %0d below the bound of %0d", worst,
             SweepSlack, TruncateBound);
      errors++;
    end
  endtask

  // All four writers cut on one edge, so that their done requests meet
  task automatic directed_truncate_together();
    int most_waited = 0;
    int worst = 0;
    while (writer_active != '0 || token_pending != '0) @(negedge clk);
    for (int c = 0; c < Chips; c++) begin
      directed_frag[c] = null;
      record_hits[c] = HitMapW;
    end
    for (int delay = 1; delay <= SweepDelays; delay++) begin
      Frag group[Chips];
      int quiet = 0;
      group = '{default: null};
      @(negedge clk);
      #1ns;
      for (int c = 0; c < Chips; c++) directed_records[c] = SweepRecords;
      for (int c = 0; c < Chips; c++) begin
        wait (directed_frag[c] != null);
        group[c] = directed_frag[c];
        directed_frag[c] = null;
      end
      @(negedge clk);
      while (group[0].header_cycle == 0 || cycle < group[0].header_cycle + delay) @(negedge clk);
      for (int c = 0; c < Chips; c++) begin
        trunc_entry[c]   = EntryW'(group[c].entry);
        trunc_request[c] = 1'b1;
      end
      for (int c = 0; c < Chips; c++) wait (group[c] != null && group[c].done_seen);
      while (quiet < 2) begin
        @(negedge clk);
        quiet = (token_pending != '0) ? 0 : quiet + 1;
      end
      for (int c = 0; c < Chips; c++) begin
        if (group[c].close_kind != CloseTruncate) begin
          $error("truncation together, delay %0d: chip %0d closed by %s", delay, c,
                 group[c].close_kind.name());
          errors++;
        end else begin
          if (done_wait[c] > most_waited) most_waited = done_wait[c];
          if (last_truncate_latency[c] > worst) worst = last_truncate_latency[c];
        end
      end
    end
    for (int c = 0; c < Chips; c++) record_hits[c] = 0;
    $display("truncation together: worst %0d cycles, a done request waited %0d cycles at most",
             worst, most_waited);
    if (most_waited != Chips - 1) begin
      $error("truncation together: done requests waited %0d cycles at most, expected %0d",
             most_waited, Chips - 1);
      errors++;
    end
  endtask

  // Fragments of given lengths, one at a time on each reader, then in bursts on both. Records of
  // one hit have 27 bits, so 1, 2, 3, 4, 5, 18, 19 and 22 of them fill 1, 2, 3, 4, 5, 16, 17 and 19
  // words. A fragment of 1 to 3 words is read with no buffer read at all, and one of 17 or 19 words
  // has a last page that holds only its partial last word. The reader must read exactly the full
  // words, pulse read_fetched once for each, free every page, end every chain once, and leave the
  // lost pages and error counts as the breaks give them. A broken chain has its head page's link
  // entry flipped, with no full word past the head page, or, for a chain of 33 words, the entry of
  // its second page. Neither break loses a payload word, so no word is marked corrupt and the
  // fragment is not counted as corrupted, while the link error and the lost page are counted.
  localparam int LengthRecords[8] = '{1, 2, 3, 4, 5, 18, 19, 22};
  localparam int LengthWords[8] = '{1, 2, 3, 4, 5, 16, 17, 19};
  localparam int SecondBreakRecords = 38;
  localparam int SecondBreakWords = 33;

  longint reads_seen[Readers];
  longint fetched_seen[Readers];
  longint empty_seen[Readers];
  int length_steps = 0;
  int length_breaks = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int u = 0; u < Readers; u++) begin
        reads_seen[u] += longint'(u_dut.buf_read_grant[u]);
        fetched_seen[u] += longint'(u_dut.read_fetched[u]);
        empty_seen[u] += longint'(reader_empty_free[u]);
      end
    end
  end

  task automatic directed_one_hit(int chip, int records, output Frag f);
    record_hits[chip] = 1;
    directed_records[chip] = records;
    wait (directed_frag[chip] != null);
    f = directed_frag[chip];
    directed_frag[chip] = null;
    record_hits[chip] = 0;
  endtask

  // Two flips in a link entry, which breaks the chain where the reader decodes it
  task automatic flip_link_double(Frag f, int page);
    automatic int first = $urandom_range(15);
    automatic int second = (first + 1 + $urandom_range(14)) % 16;
    `GLD_LINK_ARRAY[page][first] = ~`GLD_LINK_ARRAY[page][first];
    `GLD_LINK_ARRAY[page][second] = ~`GLD_LINK_ARRAY[page][second];
    f.ecc_touched = 1'b1;
    expected_uncorrectable++;
    expect_fatal(ArrayLink, page);
  endtask

  // break_at: 0 none, 1 the head page's link entry, 2 the second page's
  task automatic directed_length(int reader, int records, int words, int break_at);
    automatic int chip = length_steps % Chips;
    automatic longint reads_before = reads_seen[reader];
    automatic longint fetched_before = fetched_seen[reader];
    automatic longint empty_before = empty_seen[reader];
    automatic longint short_before = short_frees[reader];
    automatic int waited = 0;
    automatic int full = words / 4;
    Frag f;
    directed_one_hit(chip, records, f);
    wait (f.done_seen);
    @(negedge clk);
    desc_pick = f;
    wait (f.desc_checked);
    length_steps++;
    if (f.words != words) begin
      $error("lengths: fragment of %0d records has %0d words, expected %0d", records, f.words,
             words);
      errors++;
      return;
    end
    if (break_at == 1) begin
      flip_link_double(f, f.head);
      break_after_head(f);
      expected_lost += f.pages - 1;
    end else if (break_at == 2) begin
      // The head page's link entry names the second page. The third holds only the partial last
      // word, so nothing is marked.
      automatic int second_page = int'(`GLD_LINK_ARRAY[f.head][PageW-1:0]);
      flip_link_double(f, second_page);
      f.freed_pages = 2;
      expected_lost += f.pages - 2;
    end
    if (break_at != 0) length_breaks++;
    @(negedge clk);
    command_pick[reader] = f;
    while ((live_frags[chip] != 0 || !u_dut.reader_idle_each[reader]) && waited < 400) begin
      @(negedge clk);
      waited++;
    end
    if (waited >= 400) begin
      $error("lengths: fragment of %0d words on reader %0d not read back", words, reader);
      errors++;
    end
    if (reads_seen[reader] - reads_before != full || fetched_seen[reader] - fetched_before != full)
    begin
      $error("lengths: fragment of %0d words, break %0d, on reader %0d: %0d buffer reads and %0d read_fetched pulses, expected %0d",
             words, break_at, reader, reads_seen[reader] - reads_before,
             fetched_seen[reader] - fetched_before, full);
      errors++;
    end
    // A fragment of one to three words frees its page as its command is taken, and the fetcher
    // frees without a read only a longer chain's last page with no full word, which a break leaves
    // out
    if (short_frees[reader] - short_before != longint'(words < 4) || empty_seen[reader] - empty_before
        != longint'(break_at == 0 && words > PageLanes && words % PageLanes < 4)) begin
      $error("lengths: fragment of %0d words, break %0d, on reader %0d: %0d pages freed at the command and %0d by the fetcher without a read",
             words, break_at, reader, short_frees[reader] - short_before,
             empty_seen[reader] - empty_before);
      errors++;
    end
    if (u_dut.u_page_alloc.chains[chip].stored != '0 || u_dut.reader_release_valid != '0) begin
      $error("lengths: fragment of %0d words on reader %0d: chip %0d keeps %0d chains stored",
             words, reader, chip, u_dut.u_page_alloc.chains[chip].stored);
      errors++;
    end
  endtask

  task automatic directed_lengths();
    Frag burst[$];
    int waited = 0;
    desc_hold = 1'b1;
    hold_reads = 1'b1;
    reader_ready_percent[0] = 100;
    reader_ready_percent[1] = 100;
    for (int reader = 0; reader < Readers; reader++) begin
      foreach (LengthRecords[i]) directed_length(reader, LengthRecords[i], LengthWords[i], 0);
      directed_length(reader, LengthRecords[6], LengthWords[6], 1);
      directed_length(reader, LengthRecords[7], LengthWords[7], 1);
      directed_length(reader, SecondBreakRecords, SecondBreakWords, 2);
    end

    // Bursts: every length on each chip, stored with the reads held, then read on both readers
    // with commands back to back
    for (int round = 0; round < 4; round++) begin
      for (int i = 0; i < $size(LengthRecords); i++) begin
        automatic Frag f;
        automatic int chip = (i + round) % Chips;
        directed_one_hit(chip, LengthRecords[(i + 3 * round) % $size(LengthRecords)], f);
        burst.push_back(f);
      end
    end
    foreach (burst[i]) begin
      wait (burst[i].done_seen);
      @(negedge clk);
      desc_pick = burst[i];
      wait (burst[i].desc_checked);
    end
    @(negedge clk);
    while (burst.size() != 0) begin
      for (int u = 0; u < Readers; u++) begin
        if (command_pick[u] == null && burst.size() != 0) command_pick[u] = burst.pop_front();
      end
      @(negedge clk);
    end
    while ((live_frags[0] != 0 || live_frags[1] != 0 || live_frags[2] != 0 || live_frags[3] != 0)
           && waited < 2000) begin
      @(negedge clk);
      waited++;
    end
    if (waited >= 2000) begin
      $error("lengths: burst not read back");
      errors++;
    end
    repeat (8) @(negedge clk);
    desc_hold = 1'b0;
    hold_reads = 1'b0;
    reader_ready_percent[0] = read_ready_percent;
    reader_ready_percent[1] = second_ready_percent;
    $display("lengths: %0d fragments one at a time, %0d of them broken, then %0d in bursts; pages freed at the command %0d and %0d, by the fetcher without a read %0d and %0d, chains ending on such a page %0d and %0d",
             length_steps, length_breaks, 4 * $size(LengthRecords), short_frees[0],
             short_frees[1], empty_seen[0], empty_seen[1], empty_chain_ends[0],
             empty_chain_ends[1]);
    if (empty_chain_ends[0] == 0 || empty_chain_ends[1] == 0) begin
      $error("lengths: no chain ended on a page freed without a read on each reader");
      errors++;
    end
  endtask

  task automatic check_ecc(string when);
    settle_beaten_links();
    if (seen_corrected != expected_corrected || seen_uncorrectable != expected_uncorrectable) begin
      $error("%s: %0d codewords corrected and %0d uncorrectable, expected %0d and %0d", when,
             seen_corrected, seen_uncorrectable, expected_corrected, expected_uncorrectable);
      errors++;
    end
    for (int c = 0; c < Chips; c++) begin
      if (seen_corrupted[c] != expected_corrupted[c]) begin
        $error("%s: chip %0d counted %0d corrupted fragments, expected %0d", when, c,
               seen_corrupted[c], expected_corrupted[c]);
        errors++;
      end
    end
    if (expected_fatal.size() != 0) begin
      $error("%s: %0d fatal errors not settled, the first in array %0d at %0d read on edge %0d",
             when, expected_fatal.size(), expected_fatal[0].array, expected_fatal[0].address,
             expected_fatal[0].read_edge);
      errors++;
    end
    if (seen_lost != expected_lost) begin
      $error("%s: %0d pages lost, expected %0d", when, seen_lost, expected_lost);
      errors++;
    end
    // At idle every lost page has come back through a rebuild
    if ((expected_lost == 0 && seen_rebuilds != expected_rebuilds)
        || (expected_lost != 0 && seen_rebuilds <= expected_rebuilds)) begin
      $error("%s: %0d rebuilds with %0d pages lost and %0d asked for", when, seen_rebuilds,
             expected_lost, expected_rebuilds);
      errors++;
    end
    if (ecc_report.pages_lost != '0 || ecc_report.guarantee_at_risk) begin
      $error("%s: %0d pages lost at idle", when, ecc_report.pages_lost);
      errors++;
    end
  endtask

  // Fatal errors of one edge. Only the first of descriptor, link table and FIFO is reported when
  // they meet, and the others are never reported. A descriptor or FIFO error is due a fixed number
  // of edges after its read. A link entry is reported when its reader decodes it, or is beaten by
  // a descriptor, which then leaves its codeword in the uncorrectable count of that edge.
  function automatic void check_fatal_report();
    int desc_due = -1;
    int fifo_due = -1;
    int link = -1;
    int reported = ecc_report.fatal ? int'(ecc_report.fatal_array) : -1;
    int address = int'(ecc_report.fatal_address);
    int due;

    foreach (expected_fatal[i]) begin
      automatic fatal_t f = expected_fatal[i];
      if (f.read_edge < 0) continue;
      if (f.array == ArrayDescriptor && f.read_edge + DescReportEdges == cycle) desc_due = i;
      if (f.array == ArrayFifo && f.read_edge + FifoReportEdges == cycle) fifo_due = i;
      if (f.array == ArrayLink && reported == ArrayLink && f.address == address
          && f.read_edge < cycle) begin
        link = i;
      end
    end

    // The report, with the descriptor first, then the link table, then the FIFO
    if (desc_due >= 0) begin
      if (reported != ArrayDescriptor || address != expected_fatal[desc_due].address) begin
        $error("cycle %0d: descriptor %0d read with a double error, but fatal %0b array %0d at %0d reported",
               cycle, expected_fatal[desc_due].address, ecc_report.fatal, reported, address);
        errors++;
      end
    end else if (reported == ArrayLink) begin
      if (link < 0) begin
        $error("cycle %0d: fatal error in link entry %0d with no double error read there", cycle,
               address);
        errors++;
      end
    end else if (fifo_due >= 0) begin
      if (reported != ArrayFifo || address != expected_fatal[fifo_due].address) begin
        $error("cycle %0d: FIFO slot %0d read with a double error, but fatal %0b array %0d at %0d reported",
               cycle, expected_fatal[fifo_due].address, ecc_report.fatal, reported, address);
        errors++;
      end
    end else if (reported >= 0) begin
      $error("cycle %0d: fatal error in array %0d at %0d with no double error due there", cycle,
             reported, address);
      errors++;
    end

    // Every error due here is counted here, reported or not
    due = int'(desc_due >= 0) + int'(fifo_due >= 0) + int'(link >= 0);
    if (int'(ecc_report.uncorrectable) < due) begin
      $error("cycle %0d: %0d uncorrectable codewords counted with %0d fatal errors due", cycle,
             ecc_report.uncorrectable, due);
      errors++;
    end
    if (desc_due >= 0 && int'(ecc_report.uncorrectable) > due) begin
      link_beaten.push_back('{cycle: cycle, spare: int'(ecc_report.uncorrectable) - due,
                              fifo: fifo_due >= 0});
    end
    if (desc_due >= 0 && fifo_due >= 0) fatal_meetings[1]++;
    if (link >= 0 && fifo_due >= 0) fatal_meetings[2]++;
    if (reported >= 0) fatal_reports[reported]++;
    for (int i = expected_fatal.size() - 1; i >= 0; i--) begin
      if (i == desc_due || i == fifo_due || i == link) expected_fatal.delete(i);
    end
  endfunction

  // Link errors of chains read to their end and never reported. Each must have met a descriptor
  // on an edge after its read whose count holds a codeword beside those due. A buffer word decoded
  // with a double error on that edge would pass for one.
  function automatic void settle_beaten_links();
    for (int i = expected_fatal.size() - 1; i >= 0; i--) begin
      automatic bit settled = 1'b0;
      if (expected_fatal[i].array != ArrayLink || expected_fatal[i].read_edge < 0) continue;
      foreach (link_beaten[b]) begin
        if (link_beaten[b].cycle <= expected_fatal[i].read_edge || link_beaten[b].spare == 0) continue;
        link_beaten[b].spare--;
        if (link_beaten[b].fifo) begin
          fatal_meetings[1]--;
          fatal_meetings[3]++;
        end else begin
          fatal_meetings[0]++;
        end
        settled = 1'b1;
        break;
      end
      if (!settled) begin
        $error("link entry %0d read on edge %0d with a double error, never reported and met by no descriptor",
               expected_fatal[i].address, expected_fatal[i].read_edge);
        errors++;
      end
      expected_fatal.delete(i);
    end
  endfunction

  // Error correction monitor, called from the page ownership check on every edge
  task automatic ecc_monitor();
    if (!rst_n) begin
      last_lost = '0;
      last_draining = 1'b0;
    end else begin
      seen_corrected += ecc_report.corrected;
      seen_uncorrectable += ecc_report.uncorrectable;
      for (int c = 0; c < Chips; c++) begin
        seen_corrupted[c] += counts[c].fragment_corrupted
            + second_reader_counts[c].fragment_corrupted + descriptor_counts[c].fragment_corrupted;
      end

      // Reader marks and corrupt descriptor of one chip on one edge, each counted by its own source
      for (int c = 0; c < Chips; c++) begin
        automatic int reader_marks = int'(u_dut.reader_corrupted[0][c]) + int'(u_dut.reader_corrupted[1][c]);
        automatic bit desc_mark = desc_rsp_corrupt && (u_dut.desc_rsp_chip == ChipW'(c));
        automatic int step = int'(counts[c].fragment_corrupted)
            + int'(second_reader_counts[c].fragment_corrupted) + int'(descriptor_counts[c].fragment_corrupted);
        if (reader_marks != 0) last_reader_mark[c] = cycle;
        if (desc_mark) last_corrupt_desc[c] = cycle;
        if (reader_marks != 0 && desc_mark) begin
          double_mark_edges[c]++;
          last_double_mark[c] = cycle;
        end
        if (step != reader_marks + int'(desc_mark)) begin
          $error("chip %0d: corrupted fragments rose by %0d at cycle %0d, with %0d chains and %0d descriptors marked",
                 c, step, cycle, reader_marks, desc_mark);
          errors++;
        end
      end
      if (ecc_report.rebuild) begin
        seen_rebuilds++;
        stranded_pages = 0;
      end
      check_fatal_report();
      // Pages lost by errors, leaving out the prefetched pages that a rebuild drains
      if (u_dut.u_page_alloc.lost_pages > last_lost && !last_draining) begin
        seen_lost += longint'(u_dut.u_page_alloc.lost_pages - last_lost);
      end
      last_lost = u_dut.u_page_alloc.lost_pages;
      last_draining = u_dut.u_page_alloc.loss.draining;
      if (ecc_report.guarantee_at_risk) at_risk_cycles++;
      if (ecc_report.guarantee_at_risk
          !== (int'(ecc_report.pages_lost) > int'(Pages) - Chips * int'(cfg.guarantee_pages))) begin
        $error("guarantee at risk %0b with %0d pages lost", ecc_report.guarantee_at_risk,
               ecc_report.pages_lost);
        errors++;
      end
    end
  endtask

  task automatic injector();
    forever begin
      repeat ($urandom_range(60, 200)) @(negedge clk);
      if (inject_enabled && rst_n && !stop_traffic
          && sent_counter[0] * 100 < frags_per_chip * inject_stop_percent) begin
        inject_one($urandom_range(9));
      end
    end
  endtask

  task automatic apply_mode();
    cfg = CfgReset;
    frags_per_chip = 300;
    max_records = 30;
    min_records = 1;
    zero_percent = 15;
    truncate_percent = 0;
    drop_trailer_percent = 0;
    reset_period = 0;
    read_ready_percent = 70;
    fast_desc_percent = 50;
    gap_max = 6;
    sync_percent = 0;
    live_limit = 8;
    sync_patience = 80;
    command_percent = 50;
    exact_prediction = 1'b0;
    hold_reads = 1'b0;
    chip_enabled = '1;
    active_readers = 1;
    second_ready_percent = 40;
    // Exact modes predict every kept prefix, the others check prefixes and counts only
    case (mode)
      "exact": begin
        cfg.guarantee_pages = 9'd128;
        cfg.credit_depth = 16'hFFFF;
        cfg.credit_rate = 12'hFFF;
        sync_percent = 30;
        // Long enough for a group of all four chips to form often while the reader is busy
        sync_patience = 400;
        exact_prediction = 1'b1;
      end
      // No refill, so credit alone decides the cut
      "credit": begin
        cfg.guarantee_pages = 9'd128;
        cfg.credit_depth = 16'd600;
        cfg.credit_rate = 12'd0;
        frags_per_chip = 150;
        exact_prediction = 1'b1;
      end
      // One chip fills its guarantee and its pool share with reads held
      "quota": begin
        cfg.guarantee_pages = 9'd100;
        cfg.pool_alpha_log2 = 3'd5;
        cfg.credit_depth = 16'hFFFF;
        cfg.credit_rate = 12'hFFF;
        chip_enabled = 4'b0001;
        hold_reads = 1'b1;
        live_limit = 64;
        frags_per_chip = 60;
        min_records = 40;
        max_records = 100;
        zero_percent = 5;
        exact_prediction = 1'b1;
      end
      "random": begin
        truncate_percent = 15;
        read_ready_percent = 50;
        sync_percent = 10;
        live_limit = 16;
        max_records = 40;
      end
      // All chips against a small guarantee, little credit and slow reads
      "pressure": begin
        cfg.guarantee_pages = 9'd16;
        cfg.pool_alpha_log2 = 3'd2;
        cfg.credit_rate = 12'd60;
        cfg.credit_depth = 16'd200;
        truncate_percent = 5;
        read_ready_percent = 25;
        live_limit = 40;
        max_records = 60;
        sync_percent = 10;
      end
      // Block reset in mid-traffic, then tokens on the first edge after it
      "midreset": begin
        truncate_percent = 10;
        read_ready_percent = 60;
        live_limit = 16;
      end
      // Chip resets and missing trailers
      "reset": begin
        truncate_percent = 10;
        drop_trailer_percent = 5;
        reset_period = 600;
        read_ready_percent = 60;
        live_limit = 16;
      end
      // Random traffic with flips in every SRAM
      "ecc": begin
        truncate_percent = 10;
        read_ready_percent = 60;
        live_limit = 16;
        max_records = 60;
        inject_enabled = 1'b1;
        inject_stop_percent = 70;
        fast_desc_percent = 20;
      end
      // Both readers under their own backpressure
      "dual": begin
        active_readers = 2;
        truncate_percent = 15;
        read_ready_percent = 50;
        second_ready_percent = 35;
        sync_percent = 10;
        live_limit = 24;
        max_records = 40;
      end
      // Both readers with flips in every SRAM
      "dual_ecc": begin
        active_readers = 2;
        truncate_percent = 10;
        read_ready_percent = 60;
        second_ready_percent = 45;
        live_limit = 24;
        max_records = 60;
        inject_enabled = 1'b1;
        inject_stop_percent = 70;
        fast_desc_percent = 20;
      end
      // Lone truncations with the buffer port full, then traffic on both readers
      "truncate_bound": begin
        active_readers = 2;
        cfg.guarantee_pages = 9'd128;
        cfg.credit_depth = 16'hFFFF;
        cfg.credit_rate = 12'hFFF;
        truncate_percent = 15;
        read_ready_percent = 50;
        second_ready_percent = 35;
        live_limit = 24;
        max_records = 40;
      end
      // Head pages read while their decode waits for the link port, then bursts of fragments of
      // one to nine words on both readers while the writers return spares, so that pages with no
      // full word and pages read for one word meet in the release FIFOs
      "reader_asks": begin
        active_readers = 2;
        cfg.guarantee_pages = 9'd128;
        cfg.credit_depth = 16'hFFFF;
        cfg.credit_rate = 12'hFFF;
        read_ready_percent = 100;
        second_ready_percent = 100;
        command_percent = 100;
        min_records = 1;
        max_records = 6;
        zero_percent = 30;
        gap_max = 3;
        live_limit = 24;
        frags_per_chip = 600;
      end
      // Fragments of 1 to 19 words and chains broken before a page with no full word, then traffic
      "full_words": begin
        active_readers = 2;
        cfg.guarantee_pages = 9'd128;
        cfg.credit_depth = 16'hFFFF;
        cfg.credit_rate = 12'hFFF;
        frags_per_chip = 60;
        live_limit = 16;
      end
      // Two chains ending on one edge, with pages lost and with none, then traffic on both
      "chain_pair": begin
        active_readers = 2;
        frags_per_chip = 40;
        live_limit = 16;
      end
      // Fatal errors of two arrays on one edge, then traffic
      "ecc_same_edge": begin
        active_readers = 2;
        cfg.credit_depth = 16'hFFFF;
        cfg.credit_rate = 12'hFFF;
        frags_per_chip = 40;
        live_limit = 16;
      end
      // Flips through the inject port and a rebuild asked for at idle, then traffic
      "ecc_directed": begin
        frags_per_chip = 100;
        live_limit = 16;
      end
      // Inject port flips that pass partial last words by, then traffic
      "ecc_inject_partial": begin
        cfg.guarantee_pages = 9'd128;
        cfg.credit_depth = 16'hFFFF;
        cfg.credit_rate = 12'hFFF;
        frags_per_chip = 60;
        live_limit = 16;
      end
      // Random traffic and random inject requests, some written on the edge of a take or the
      // edge after it
      "ecc_inject_random": begin
        truncate_percent = 15;
        read_ready_percent = 50;
        sync_percent = 10;
        live_limit = 16;
        max_records = 40;
        inject_random = 1'b1;
      end
      // Stranded charges against spare returns, then traffic
      "ecc_strand_race": begin
        frags_per_chip = 40;
        live_limit = 16;
      end
      // Rebuilds asked for on the edge of a writer's first grant, then traffic
      "ecc_rebuild_race": begin
        frags_per_chip = 40;
        live_limit = 16;
      end
      // A chain and a descriptor of one chip corrupted on one edge, then traffic
      "ecc_collide": begin
        frags_per_chip = 100;
        live_limit = 16;
      end
      default: $fatal(1, "unknown mode %s", mode);
    endcase
  endtask

  // Block reset in mid-traffic: the testbench forgets everything in flight, as the DUT does
  task automatic block_reset();
    @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    driver_flush = 1'b1;
    repeat (2) @(negedge clk);
    for (int c = 0; c < Chips; c++) begin
      open_frag[c] = null;
      sent_frags[c].delete();
      wait_done[c].delete();
      truncate_plans[c].delete();
      count_pending[c] = 1'b0;
      chip_pages[c] = 0;
      live_frags[c] = 0;
      trunc_request[c] = 1'b0;
      records_taken[c] = 0;
      records_kept[c] = 0;
      expected_fragment_truncated[c] = 0;
      seen_regions_truncated[c] = 0;
      seen_fragment_truncated[c] = 0;
      sender_marked[c] = 0;
      truncated_descs[c] = 0;
      sent_counter[c] = 0;
      for (int e = 0; e < Entries; e++) slot_busy[e][c] = 1'b0;
    end
    done_pool.delete();
    read_pool.delete();
    reading.delete();
    desc_inflight.delete();
    desc_due.delete();
    for (int u = 0; u < Readers; u++) begin
      expected_words[u].delete();
      expected_owner[u].delete();
      awaiting_free[u].delete();
      chain_releases[u] = 0;
      expected_since[u].delete();
      command_frag[u] = null;
      first_word_from[u] = 0;
    end
    sync_wait = '0;
    sync_member = '0;
    at_barrier = '0;
    driver_flush = 1'b0;
    if (used_pages != '0 || u_dut.u_page_alloc.free_pages != PageCountW'(Pages)) begin
      $error("in reset: %0d pages used, %0d free", used_pages, u_dut.u_page_alloc.free_pages);
      errors++;
    end

    // Release just after an edge, so the drivers' first tokens meet the first edge out of reset
    @(posedge clk);
    #1ns rst_n = 1'b1;
    midreset_cycle = cycle;
  endtask

  task automatic drain();
    int quiet = 0;
    stop_traffic = 1'b1;
    hold_reads   = 1'b0;
    while (quiet < 50) begin
      @(negedge clk);
      for (int c = 0; c < Chips; c++) begin
        if (open_frag[c] != null && !token_pending[c] && !trunc_request[c]
            && cycle - open_frag[c].header_cycle > 100) begin
          trunc_entry[c]   = EntryW'(open_frag[c].entry);
          trunc_request[c] = 1'b1;
        end
      end
      if (token_pending == '0 && writer_active == '0 && done_pool.size() == 0
          && read_pool.size() == 0 && reading.size() == 0 && desc_inflight.size() == 0
          && read_cmd_valid == '0 && !done_valid)
        quiet++;
      else quiet = 0;
    end
  endtask

  task automatic check_idle(string when);
    repeat (5) @(negedge clk);
    check_ecc(when);
    for (int u = 0; u < Readers; u++) begin
      if (awaiting_free[u].size() != 0) begin
        $error("%s: reader %0d has %0d chains whose end was never freed", when, u,
               awaiting_free[u].size());
        errors++;
      end
    end
    for (int c = 0; c < Chips; c++) begin
      if (u_dut.u_page_alloc.chains[c].stored != '0) begin
        $error("%s: chip %0d still counts %0d stored chains", when, c,
               u_dut.u_page_alloc.chains[c].stored);
        errors++;
      end
    end
    if (used_pages != '0 || u_dut.u_page_alloc.free_pages != PageCountW'(Pages)) begin
      $error("%s: %0d pages used and %0d free at idle", when, used_pages,
             u_dut.u_page_alloc.free_pages);
      errors++;
    end
    for (int c = 0; c < Chips; c++) begin
      if (wait_done[c].size() != 0 || sent_frags[c].size() != 0) begin
        $error("%s: chip %0d has %0d fragments without a done", when, c, wait_done[c].size());
        errors++;
      end
      if (live_frags[c] != 0) begin
        $error("%s: chip %0d has %0d fragments not read back", when, c, live_frags[c]);
        errors++;
      end
      if (seen_regions_truncated[c] != records_taken[c] - records_kept[c]) begin
        $error("%s: chip %0d regions truncated %0d, expected %0d (%0d taken, %0d kept)", when, c,
               seen_regions_truncated[c], records_taken[c] - records_kept[c], records_taken[c],
               records_kept[c]);
        errors++;
      end
      if (seen_fragment_truncated[c] != expected_fragment_truncated[c]) begin
        $error("%s: chip %0d fragments truncated %0d, expected %0d", when, c,
               seen_fragment_truncated[c], expected_fragment_truncated[c]);
        errors++;
      end
      // Writer and sender together count every truncated fragment exactly once. A fragment cut by
      // a truncation order whose trailer was lost stays pending until the next header.
      if (seen_fragment_truncated[c] + sender_marked[c] + longint'(count_pending[c])
          != truncated_descs[c]) begin
        $error(
            "%s: chip %0d fragments truncated %0d by the buffer, %0d by the sender, %0d pending, but %0d descriptors are truncated",
            when, c, seen_fragment_truncated[c], sender_marked[c], count_pending[c],
            truncated_descs[c]);
        errors++;
      end
    end
  endtask

  // One fragment on chip 1 against a chip reset, with the outcome the specification gives.
  // A negative reset_after resets the chip before the header reaches the buffer.
  task automatic directed_chip_reset(string name, int records, int reset_after, int reset_cycles,
                                     parser_reset_e outcome, int prefix, int trailer_gap,
                                     bit truncate_first, bit expect_truncated,
                                     int expect_buffer_count, int expect_kept);
    localparam int Chip = 1;
    longint buffer_before = seen_fragment_truncated[Chip];
    longint sender_before = sender_marked[Chip];
    longint descs_before = truncated_descs[Chip];
    int quiet = 0;
    Frag f;
    reset_parser_mode[Chip] = int'(outcome);
    reset_prefix[Chip] = prefix;
    directed_trailer_gap[Chip] = trailer_gap;
    directed_frag[Chip] = null;
    @(negedge clk);
    if (reset_after < 0) begin
      chip_reset[Chip] = 1'b1;
      @(negedge clk);
      directed_records[Chip] = records;
      wait (directed_frag[Chip] != null);
      f = directed_frag[Chip];
      repeat (reset_cycles) @(negedge clk);
      chip_reset[Chip] = 1'b0;
    end else begin
      directed_records[Chip] = records;
      wait (directed_frag[Chip] != null);
      f = directed_frag[Chip];
      while (f.header_cycle == 0 || f.accepted < reset_after) @(negedge clk);
      if (truncate_first) begin
        trunc_entry[Chip]   = EntryW'(f.entry);
        trunc_request[Chip] = 1'b1;
        @(negedge clk);
      end
      chip_reset[Chip] = 1'b1;
      repeat (reset_cycles) @(negedge clk);
      chip_reset[Chip] = 1'b0;
    end

    // Wait for the descriptor, the last token and the read back
    while (!f.desc_checked || live_frags[Chip] != 0 || quiet < 8) begin
      @(negedge clk);
      quiet = token_pending[Chip] ? 0 : quiet + 1;
    end
    $display(
        "%s: %0d records accepted, %0d kept, truncated %0b, counted %0d by the buffer and %0d by the sender",
        name, f.accepted, f.kept, f.desc_truncated, seen_fragment_truncated[Chip] - buffer_before,
        sender_marked[Chip] - sender_before);
    if (f.desc_truncated != expect_truncated || f.kept != expect_kept) begin
      $error("%s: truncated %0b with %0d regions kept, expected %0b with %0d", name,
             f.desc_truncated, f.kept, expect_truncated, expect_kept);
      errors++;
    end
    if (seen_fragment_truncated[Chip] - buffer_before != expect_buffer_count) begin
      $error("%s: buffer counted %0d truncated fragments, expected %0d", name,
             seen_fragment_truncated[Chip] - buffer_before, expect_buffer_count);
      errors++;
    end
    if ((seen_fragment_truncated[Chip] - buffer_before) + (sender_marked[Chip] - sender_before)
        != longint'(expect_truncated) || truncated_descs[Chip] - descs_before != longint'(expect_truncated))
    begin
      $error(
          "%s: %0d counts in all for %0d truncated fragments", name,
          (seen_fragment_truncated[Chip] - buffer_before) + (sender_marked[Chip] - sender_before),
          truncated_descs[Chip] - descs_before);
      errors++;
    end
    reset_parser_mode[Chip] = -1;
    reset_prefix[Chip] = -1;
  endtask

  initial begin
    for (int c = 0; c < Chips; c++) begin
      trunc_request[c] = 1'b0;
      trunc_entry[c] = '0;
      sync_wait[c] = 1'b0;
      reset_handled[c] = 1'b0;
      reset_parser_mode[c] = -1;
      reset_prefix[c] = -1;
      directed_records[c] = -1;
      directed_trailer_gap[c] = 0;
      directed_frag[c] = null;
    end
    for (int c = 0; c < Chips; c++) begin
      expected_corrupted[c] = 0;
      seen_corrupted[c] = 0;
      double_mark_edges[c] = 0;
      last_double_mark[c] = -1;
      last_reader_mark[c] = -1;
      last_corrupt_desc[c] = -1;
    end
    inject_enabled = 1'b0;
    desc_hold = 1'b0;
    desc_pick = null;
    race_watch = 1'b0;
    pair_watch = 1'b0;
    meet_watch = 1'b0;
    stop_traffic = 1'b0;
    driver_flush = 1'b0;
    midreset_cycle = 0;
    first_edge_headers = 0;
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 400000;
    if (!$value$plusargs("trace_chip=%d", trace_chip)) trace_chip = -1;
    void'($value$plusargs("trace_from=%d", trace_from));
    void'($value$plusargs("trace_to=%d", trace_to));
    apply_mode();
    void'($value$plusargs("inject_every=%d", inject_every));
    void'($value$plusargs("read_ready_percent=%d", read_ready_percent));
    void'($value$plusargs("second_ready_percent=%d", second_ready_percent));
    reader_ready_percent[0] = read_ready_percent;
    reader_ready_percent[1] = second_ready_percent;
    foreach (command_pick[u]) command_pick[u] = null;
    if ($value$plusargs("guarantee=%d", guarantee_override)) begin
      cfg.guarantee_pages = PageW'(guarantee_override);
    end
    sched_desc_valid = 1'b0;
    sched_desc = '0;
    fast_desc = 1'b0;
    rst_n = 1'b1;
    #1ns rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    if (mode == "midreset") begin
      repeat ($urandom_range(3000, 8000)) @(negedge clk);
      block_reset();
      repeat (3) @(negedge clk);
      if (first_edge_headers != Chips) begin
        $error("%0d headers taken on the first edge after reset, expected %0d", first_edge_headers,
               Chips);
        errors++;
      end
    end

    // The chip reset cases one by one, with no other traffic
    if (mode == "reset") begin
      stop_traffic = 1'b1;
      repeat (20) @(negedge clk);
      // Header bound and records stored when the reset comes, the parser still open
      directed_chip_reset("reset mid-fragment", 20, 6, 4, ParserOpen, 2, 0, 1'b0, 1'b1, 0, 6);
      // Trailer already past the parser, records still on their way
      directed_chip_reset("reset after the parser's trailer", 14, 4, 3, ParserClosed, 0, 0, 1'b0,
                          1'b1, 1, 4);
      // Only the unmarked trailer left, and it arrives under the reset
      directed_chip_reset("unmarked trailer under reset", 5, 5, 16, ParserClosed, 0, 6, 1'b0, 1'b0,
                          0, 5);
      // Header under reset, the parser still open
      directed_chip_reset("header under reset, parser open", 6, -1, 12, ParserOpen, 3, 0, 1'b0,
                          1'b1, 0, 0);
      // Header under reset, the whole fragment already past the parser
      directed_chip_reset("header under reset, parser closed", 4, -1, 12, ParserClosed, 0, 0, 1'b0,
                          1'b1, 1, 0);
      // Truncation order one cycle ahead of the reset
      directed_chip_reset("truncation then reset", 20, 5, 4, ParserOpen, 2, 0, 1'b1, 1'b1, 0, 5);
      stop_traffic = 1'b0;
    end

    if (mode == "ecc_directed") begin
      stop_traffic = 1'b1;
      repeat (20) @(negedge clk);
      for (int k = 0; k < 4; k++) directed_inject(k[0], k[1], 3'($urandom_range(7)));
      directed_inject(1'b1, 1'b1, 3'd7);
      repeat (20) @(negedge clk);
      directed_reclaim();
      stop_traffic = 1'b0;
    end

    // Short fragments of 1, 2 and 3 words, each followed by one of 11 words, whose first word
    // fills, or of 4 words, whose only word is a flush that reaches its fourth lane, with single
    // and double flips in both codewords. Then fragments of 8 words that take the flip in their
    // last word.
    if (mode == "ecc_inject_partial") begin
      stop_traffic = 1'b1;
      repeat (20) @(negedge clk);
      for (int records = 1; records <= 3; records++) begin
        for (int k = 0; k < 4; k++) begin
          directed_inject_partial((records + k) % Chips, records, (k == 1 || k == 2) ? 4 : 13,
                                  1'b0, k[0], k[1], 3'($urandom_range(7)));
        end
      end
      for (int k = 0; k < 2; k++) begin
        directed_inject_partial(k, 0, 9, 1'b1, k[0], k[0], 3'($urandom_range(7)));
      end
      stop_traffic = 1'b0;
    end

    // The last chip and one below it, since a chip's index can reach past the array
    if (mode == "ecc_strand_race") begin
      stop_traffic = 1'b1;
      repeat (20) @(negedge clk);
      foreach (race_hits[c]) race_hits[c] = 0;
      for (int chip = 1; chip < Chips; chip += 2) begin
        for (int delay = 0; delay <= 20; delay++) directed_strand_race(chip, delay);
        $display("strand race on chip %0d: %0d sweep steps with the spare back on the strand edge",
                 chip, race_hits[chip]);
        if (race_hits[chip] == 0) begin
          $error("strand race on chip %0d: no sweep step met the spare's return", chip);
          errors++;
        end
      end
      stop_traffic = 1'b0;
    end

    if (mode == "ecc_rebuild_race") begin
      stop_traffic = 1'b1;
      repeat (20) @(negedge clk);
      rebuild_hits = 0;
      for (int delay = 0; delay <= 30; delay++) directed_rebuild_race(0, Chips - 1, delay);
      for (int delay = 0; delay <= 30; delay++) directed_rebuild_race(Chips - 1, 1, delay);
      $display("rebuild race: %0d sweep steps with a grant on the edge that asks for the rebuild",
               rebuild_hits);
      if (rebuild_hits == 0) begin
        $error("rebuild race: no sweep step met a grant on that edge");
        errors++;
      end
      stop_traffic = 1'b0;
    end

    if (mode == "ecc_collide") begin
      automatic int chip = $urandom_range(Chips - 1);
      stop_traffic = 1'b1;
      repeat (20) @(negedge clk);
      directed_ecc_collide(chip);
      stop_traffic = 1'b0;
    end

    if (mode == "ecc_same_edge") begin
      stop_traffic = 1'b1;
      repeat (20) @(negedge clk);
      for (int kind = 0; kind < 4; kind++) begin
        if (kind != 0) use_up_fresh_pages();
        for (int offset = -MeetOffsets; offset <= MeetOffsets; offset++) begin
          directed_same_edge(kind, offset, (offset + MeetOffsets) % Readers);
        end
        if (kind != 0) release_blocker();
      end
      $display("fatal errors on one edge: %0d of %0d steps met with a descriptor and a link entry, %0d of %0d with a descriptor and a FIFO entry, %0d of %0d with a link entry and a FIFO entry, %0d of %0d with all three",
               meet_hits[0], meet_steps[0], meet_hits[1], meet_steps[1], meet_hits[2],
               meet_steps[2], meet_hits[3], meet_steps[3]);
      foreach (meet_hits[kind]) begin
        if (meet_hits[kind] == 0) begin
          $error("fatal errors on one edge: no step met with kind %0d", kind);
          errors++;
        end
      end
      stop_traffic = 1'b0;
    end

    if (mode == "truncate_bound") begin
      stop_traffic = 1'b1;
      repeat (20) @(negedge clk);
      for (int target = 0; target < Chips; target++) directed_truncate_sweep(target);
      directed_truncate_together();
      if (sweep_at_bound == 0) begin
        $error("truncation sweep: no trial reached the bound of %0d", TruncateBound);
        errors++;
      end
      stop_traffic = 1'b0;
    end

    if (mode == "full_words") begin
      stop_traffic = 1'b1;
      repeat (20) @(negedge clk);
      directed_lengths();
      stop_traffic = 1'b0;
    end

    if (mode == "chain_pair") begin
      stop_traffic = 1'b1;
      pair_hits = '{0, 0};
      pair_held = '{0, 0};
      repeat (20) @(negedge clk);
      for (int offset = -3; offset <= 3; offset++) begin
        for (int gap = 8; gap < 40; gap++) begin
          directed_chain_pair(1'b0, offset, gap);
          directed_chain_pair(1'b1, offset, gap);
        end
      end
      $display("chain pair: last pages on the same or adjacent edges in %0d sweep steps with nothing lost and %0d with pages lost",
               pair_hits[0], pair_hits[1]);
      $display("chain pair: a last page taken on the edge of a spare return in %0d and %0d steps",
               pair_held[0], pair_held[1]);
      if (pair_hits[0] == 0 || pair_hits[1] == 0 || pair_held[0] == 0 || pair_held[1] == 0) begin
        $error("chain pair: the sweep missed both last pages on adjacent edges or a spare return on the edge of one");
        errors++;
      end
      stop_traffic = 1'b0;
    end

    if (mode == "reader_asks") begin
      stop_traffic = 1'b1;
      repeat (20) @(negedge clk);
      for (int reader = 0; reader < Readers; reader++) begin
        for (int offset = -3; offset <= 3; offset++) begin
          foreach (HeadDelayRecords[i]) begin
            directed_head_delay(reader, offset, 1'b0, HeadDelayRecords[i]);
            directed_head_delay(reader, offset, 1'b1, HeadDelayRecords[i]);
          end
        end
      end
      $display("head delay: %0d steps with a whole head page read before its decode, %0d of them with a broken link",
               head_delay_hits[0] + head_delay_hits[1], head_delay_hits[1]);
      for (int u = 0; u < Readers; u++) begin
        $display("head delay: reader %0d had a word and room without asking in %0d cycles", u,
                 unasked_cycles[u]);
      end
      if (head_delay_hits[0] == 0 || head_delay_hits[1] == 0) begin
        $error("head delay: no step read a whole head page before its decode, with and without a broken link");
        errors++;
      end
      stop_traffic = 1'b0;

      // A backlog builds while reads are held, then both readers free a page on almost every cycle
      while (sent_counter[0] < frags_per_chip || sent_counter[1] < frags_per_chip
             || sent_counter[2] < frags_per_chip || sent_counter[3] < frags_per_chip) begin
        hold_reads = 1'b1;
        repeat (300) @(negedge clk);
        hold_reads = 1'b0;
        repeat (200) @(negedge clk);
      end
      for (int u = 0; u < Readers; u++) begin
        $display("reader %0d: %0d pages freed without a read, %0d cycles with such a page held at the limit, %0d last words read at the limit, %0d entries in the release FIFO at most",
                 u, empty_frees[u], empty_waits[u], busy_last_words[u], max_release_count[u]);
        if (busy_last_words[u] == 0 || empty_waits[u] == 0) begin
          $error("reader %0d: the bursts never held a page freed without a read or read a last word at the empty-page limit",
                 u);
          errors++;
        end
      end
    end

    // Only the modes that flip bits start the injector, so the others keep their random streams
    if (inject_enabled) begin
      fork
        injector();
      join_none
    end
    if (inject_random) begin
      fork
        inject_register();
      join_none
    end

    // Traffic until every chip has sent its fragments
    wait (sent_counter[0] >= (chip_enabled[0] ? frags_per_chip : 0)
          && sent_counter[1] >= (chip_enabled[1] ? frags_per_chip : 0)
          && sent_counter[2] >= (chip_enabled[2] ? frags_per_chip : 0)
          && sent_counter[3] >= (chip_enabled[3] ? frags_per_chip : 0));
    if (mode == "quota") begin
      repeat (20) @(negedge clk);
      wait (writer_active == '0 && token_pending == '0 && done_pool.size() == 0
            && desc_inflight.size() == 0);
      repeat (5) @(negedge clk);
      $display("quota: %0d pages held by chip 0, model %0d", used_pages, chip_pages[0]);
      if (int'(used_pages) != chip_pages[0] || chip_pages[0] != quota_limit()) begin
        $error("quota: %0d pages in use, model %0d, limit %0d", used_pages, chip_pages[0],
               quota_limit());
        errors++;
      end
    end
    drain();
    check_idle("end of traffic");
    if (inject_random) check_inject_end();

    $display("mode %s: %0d fragments, %0d words checked, %0d cut, %0d empty", mode, frags_done,
             words_checked, cut_frags, zero_word_frags);
    $display("closes: %0d truncation, %0d missing trailer, %0d fragments cut by a chip reset",
             truncate_closes, header_closes, reset_cut_frags);
    $display("cycles with trailers of two or more chips while reading %0d, of all four %0d",
             multi_trailer_cycles, four_trailer_cycles);
    $display("descriptor reads on the done cycle %0d", fast_desc_reads);
    $display("descriptors with tail lanes checked %0d", tails_checked);
    for (int u = 0; u < Readers; u++) begin
      $display("reader %0d: %0d fragments, %0d words, %0d fragments with flips", u,
               reader_frags[u], reader_words[u], reader_flipped[u]);
      $display("reader %0d: read command to first word when idle %0d cycles at most", u,
               max_first_word_latency[u]);
      $display("reader %0d: bubbles %0d in %0d cycles with words owed past the first-word latency",
               u, read_bubbles[u], read_cycles[u]);
    end
    $display("flips by kind %p, %0d corrected and %0d uncorrectable codewords, %0d corrupt words",
             injections, seen_corrected, seen_uncorrectable, corrupt_words_checked);
    $display("%0d pages lost, %0d rebuilds, guarantee at risk in %0d cycles", seen_lost,
             seen_rebuilds, at_risk_cycles);
    $display("fatal errors reported: %0d descriptor, %0d link table, %0d FIFO",
             fatal_reports[ArrayDescriptor], fatal_reports[ArrayLink], fatal_reports[ArrayFifo]);
    $display("fatal errors on one edge: %0d descriptor and link, %0d descriptor and FIFO, %0d link and FIFO, %0d all three",
             fatal_meetings[0], fatal_meetings[1], fatal_meetings[2], fatal_meetings[3]);
    $display("%0d page grants, each checked against the pages out", pages_granted);
    $display("truncation to done: %0d cycles at most, %0d without the waits for the done port (bound %0d), %0d with every write granted (bound %0d)",
             max_truncate_latency, max_truncate_alone, TruncateBound, max_truncate_granted,
             GrantedBound);
    for (int c = 0; c < Chips; c++) begin
      $display("chip %0d: %0d records taken, %0d kept, %0d truncated, %0d fragments truncated", c,
               records_taken[c], records_kept[c], seen_regions_truncated[c],
               seen_fragment_truncated[c]);
      $display("chip %0d: %0d fragments corrupted, %0d edges with a chain and a descriptor marked",
               c, seen_corrupted[c], double_mark_edges[c]);
    end
    if (mode == "exact" && (multi_trailer_cycles == 0 || four_trailer_cycles == 0)) begin
      $error("too few cycles with trailers of two (%0d) and four (%0d) chips while reading",
             multi_trailer_cycles, four_trailer_cycles);
      errors++;
    end
    if (mode == "ecc" || mode == "dual_ecc") begin
      foreach (injections[kind]) begin
        if (injections[kind] == 0) begin
          $error("no flip of kind %0d was made", kind);
          errors++;
        end
      end
    end
    // With the pool empty, every lost page puts the guarantee at risk
    if (mode == "ecc" && 32'(cfg.guarantee_pages) * Chips >= Pages && at_risk_cycles == 0) begin
      $error("no cycle with the guarantee at risk although the pool is empty");
      errors++;
    end
    if (mode == "ecc_directed" && corrupt_words_checked != 3 * 4) begin
      $error("%0d words marked corrupt, expected 12 from three double flips", corrupt_words_checked);
      errors++;
    end
    // Buffer port guarantee: one access in every four cycles for a reader and in every eight
    // for a writer, so a reader waits three cycles at most and a writer seven
    for (int u = 0; u < Readers; u++) begin
      $display("reader %0d: longest wait for the buffer port %0d cycles", u, max_reader_wait[u]);
      if (max_reader_wait[u] > 3) begin
        $error("reader %0d waited %0d cycles for the buffer port", u, max_reader_wait[u]);
        errors++;
      end
    end

    // A reader with a word and room asks on every cycle and is granted within four
    for (int u = 0; u < Readers; u++) begin
      $display("reader %0d: longest wait for the port with a word and room %0d cycles, %0d such cycles without a request",
               u, max_want_wait[u], unasked_cycles[u]);
      $display("reader %0d: %0d cycles with room and no page while the walker was on a chain, %0d cycles with a head page's link read held, %0d head pages finished before their decode",
               u, walker_behind_cycles[u], head_link_waits[u], head_reads_undecided[u]);
      if (unasked_cycles[u] != 0) begin
        $error("reader %0d had a word and room without asking for the port in %0d cycles, first at cycle %0d",
               u, unasked_cycles[u], first_unasked[u]);
        errors++;
      end
      if (max_want_wait[u] > 3) begin
        $error("reader %0d had a word and room for %0d cycles without a grant", u,
               max_want_wait[u]);
        errors++;
      end
    end
    for (int c = 0; c < Chips; c++) begin
      $display("writer %0d: longest wait for the buffer port %0d cycles, for a spare return %0d cycles",
               c, max_writer_wait[c], max_return_wait[c]);
      if (max_writer_wait[c] > 7) begin
        $error("writer %0d waited %0d cycles for the buffer port", c, max_writer_wait[c]);
        errors++;
      end
      // The allocator takes every spare return on the cycle it is offered
      if (max_return_wait[c] != 0) begin
        $error("writer %0d waited %0d cycles to return a spare", c, max_return_wait[c]);
        errors++;
      end
    end
    if (active_readers == 1 && (reader_frags[1] != 0 || reader_words[1] != 0)) begin
      $error("the idle second reader gave %0d words", reader_words[1]);
      errors++;
    end
    // The fatal error steps take turns on the two readers, and their short traffic afterwards need
    // not make a reader wait
    if (active_readers == 2 && mode != "ecc_same_edge") begin
      for (int u = 0; u < Readers; u++) begin
        if (reader_words[u] == 0 || max_reader_wait[u] == 0) begin
          $error("reader %0d read %0d words and never waited for the port", u, reader_words[u]);
          errors++;
        end
      end
    end
    if (mode == "dual_ecc" && (reader_flipped[0] == 0 || reader_flipped[1] == 0)) begin
      $error("fragments with flips: %0d on reader 0 and %0d on reader 1", reader_flipped[0],
             reader_flipped[1]);
      errors++;
    end
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
