// Hit filter unit test against a model of the filter rules
module tb_gld_hit_filter;
  import gld_pkg::*;

  // One fragment as the parser sends it, and what the filter must make of it
  class fragment_c;
    int unsigned id;
    gld_bind_rsp_t answer;
    bit bound;
    gld_token_t tokens[$];
    gld_token_t expected[$];
    bit closed;
    int unsigned observed;
    int unsigned records;
    int unsigned records_pushed;
    bit [HitMapW-1:0] masked_record[$];
    int unsigned masked;
    int unsigned cut;
    int unsigned dropped;
    bit mark;
    bit done;
  endclass

  // Mode of a traffic segment
  typedef enum int {
    ModeLink,
    ModeBurst,
    ModeLong
  } mode_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;
  int unsigned max_cycles;

  always #6.25ns clk = ~clk;

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= max_cycles) begin
      $fatal(1, "WATCHDOG: no finish after %0d cycles", max_cycles);
    end
  end

  // Device under test
  localparam int unsigned Chip = 2;

  logic                             chip_reset = 1'b0;
  gld_cfg_t         [          1:0] cfg_epoch;
  logic                             cam_load_valid = 1'b0;
  gld_cam_load_t                    cam_load = '0;
  logic                             commit_pending = 1'b0;
  logic             [CamIndexW-1:0] cam_read_index = '0;
  logic             [CamIndexW-1:0] cam_read_index_last = '0;
  gld_cam_entry_t                   cam_read_entry;
  logic                             in_valid = 1'b0;
  gld_token_t                       in_token = '0;
  logic                             bind_rsp_valid = 1'b0;
  gld_bind_rsp_t                    bind_rsp = '0;
  logic                             out_valid;
  logic                             out_ready = 1'b0;
  gld_token_t                       out_token;
  gld_chip_counts_t                 counts;

  gld_hit_filter #(
      .token_t    (gld_token_t),
      .bind_rsp_t (gld_bind_rsp_t),
      .cfg_t      (gld_cfg_t),
      .counts_t   (gld_chip_counts_t),
      .cam_entry_t(gld_cam_entry_t),
      .cam_load_t (gld_cam_load_t),
      .Chip       (Chip)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .chip_reset    (chip_reset),
      .cfg_epoch     (cfg_epoch),
      .cam_load_valid(cam_load_valid),
      .cam_load      (cam_load),
      .commit_pending(commit_pending),
      .cam_read_index(cam_read_index),
      .cam_read_entry(cam_read_entry),
      .in_valid      (in_valid),
      .in_token      (in_token),
      .bind_rsp_valid(bind_rsp_valid),
      .bind_rsp      (bind_rsp),
      .out_valid     (out_valid),
      .out_ready     (out_ready),
      .out_token     (out_token),
      .counts        (counts)
  );

  // Model state
  fragment_c frags[$];
  int unsigned head_pos = 0;
  int unsigned inflight[2] = '{0, 0};
  bit epoch_now = 1'b0;
  int unsigned next_id = 0;
  int unsigned errors = 0;

  // CAM model: the CAM that each epoch's fragments see, and the CAM as a read shows it
  gld_cam_entry_t cam_bank[2][CamEntries];
  gld_cam_entry_t cam_latest[CamEntries];
  logic [RegionAddrW-1:0] hot_address[12];
  bit first_bound_seen = 1'b1;
  int unsigned drain_delay = 0;
  bit silent_until_drain = 1'b0;
  bit drained_now = 1'b0;

  // Stimulus settings of the running segment
  mode_e mode = ModeLink;
  int unsigned ready_percent = 100;
  int unsigned bound_percent = 75;
  int unsigned reset_percent_x10 = 0;
  int unsigned fragments_wanted = 0;
  int unsigned fragments_made = 0;
  bit allow_epoch_switch = 1'b0;
  int unsigned long_records = 0;
  int unsigned hot_percent = 50;

  // Totals
  longint unsigned pushed_records = 0;
  longint unsigned delivered_records = 0;
  longint unsigned dut_masked = 0;
  longint unsigned dut_truncated = 0;
  longint unsigned dut_dropped = 0;
  longint unsigned dut_marks = 0;
  longint unsigned exact_masked = 0;
  longint unsigned exact_cut = 0;
  longint unsigned exact_dropped = 0;
  longint unsigned exact_marks = 0;
  int unsigned resets_seen = 0;
  int unsigned fragments_closed = 0;
  int unsigned headers_pushed = 0;
  int unsigned answers_given = 0;
  int unsigned answers_early = 0;
  int unsigned cuts_seen = 0;
  int unsigned masks_seen = 0;
  int unsigned epoch_switches = 0;
  int unsigned handshakes = 0;
  int unsigned first_handshake = 0;
  int unsigned last_handshake = 0;
  int unsigned cam_loads = 0;
  int unsigned cam_writes_own = 0;
  int unsigned cam_writes_other = 0;
  int unsigned cam_reads = 0;
  int unsigned cam_cleared_records = 0;
  int unsigned cam_emptied_records = 0;
  int unsigned new_epoch_before_drain = 0;
  int unsigned new_epoch_after_drain = 0;
  int unsigned drains = 0;

  // Random settings
  function automatic logic [FragRegionsW-1:0] random_cap();
    case ($urandom_range(
        5
    ))
      0: return 12'd0;
      1: return 12'd1;
      2: return 12'd4095;
      3: return 12'd255;
      default: return FragRegionsW'($urandom_range(12));
    endcase
  endfunction

  function automatic gld_cfg_t random_cfg();
    gld_cfg_t cfg = CfgReset;
    cfg.tot_threshold = ($urandom_range(3) == 0) ? 4'd0 : TotW'($urandom_range(15));
    cfg.region_cap = random_cap();
    return cfg;
  endfunction

  function automatic gld_region_t random_region();
    gld_region_t region;
    region.address = {1'b0, (RegionAddrW - 1)'($urandom())};
    if ($urandom_range(99) < hot_percent) begin
      region.address = hot_address[$urandom_range(11)];
    end
    do begin
      region.hit_map = HitMapW'($urandom());
    end while (region.hit_map == '0);
    region.tot = '0;
    for (int unsigned pixel = 0; pixel < HitMapW; pixel++) begin
      if (region.hit_map[pixel]) begin
        region.tot[pixel*TotW+:TotW] = TotW'($urandom());
      end
    end
    return region;
  endfunction

  // Expected output of a fragment under one configuration
  function automatic void predict(fragment_c frag, gld_cfg_t cfg, gld_cam_entry_t cam[CamEntries]);
    int unsigned kept = 0;
    frag.expected.delete();
    frag.masked = 0;
    frag.cut = 0;
    frag.dropped = 0;
    frag.mark = 1'b0;
    frag.masked_record.delete();
    if (!frag.bound) begin
      frag.dropped = frag.records;
      return;
    end
    foreach (frag.tokens[i]) begin
      gld_token_t token = frag.tokens[i];
      token.entry = frag.answer.entry;
      token.epoch = frag.answer.epoch;
      if (token.kind == TokenRecord) begin
        logic [HitMapW-1:0] hits = '0;
        logic [HitMapW-1:0] mask = '0;
        foreach (cam[e]) begin
          if (cam[e].valid && cam[e].address == token.region.address) begin
            mask |= cam[e].mask;
          end
        end
        cam_cleared_records += ((token.region.hit_map & mask) != '0);
        cam_emptied_records += ((token.region.hit_map & ~mask) == '0);
        for (int unsigned pixel = 0; pixel < HitMapW; pixel++) begin
          if (token.region.hit_map[pixel] && !mask[pixel] &&
              token.region.tot[pixel*TotW+:TotW] >= cfg.tot_threshold) begin
            hits[pixel] = 1'b1;
          end else begin
            token.region.tot[pixel*TotW+:TotW] = '0;
          end
        end
        token.region.hit_map = hits;
        frag.masked_record.push_back(hits == '0);
        if (hits == '0) begin
          frag.masked++;
        end else if (kept < cfg.region_cap) begin
          kept++;
          frag.expected.push_back(token);
        end else begin
          frag.cut++;
        end
      end else if (token.kind == TokenTrailer) begin
        frag.mark = (frag.cut != 0) && !token.truncated;
        token.truncated = token.truncated || (frag.cut != 0);
        frag.expected.push_back(token);
      end else begin
        frag.expected.push_back(token);
      end
    end
  endfunction

  function automatic fragment_c make_fragment(int unsigned records);
    fragment_c  frag = new();
    gld_token_t token;
    frag.id = next_id++;
    frag.records = records;
    frag.bound = ($urandom_range(99) < bound_percent) && !(silent_until_drain && commit_pending);
    if (frag.bound && !first_bound_seen) begin
      first_bound_seen = 1'b1;
      if (commit_pending) begin
        new_epoch_before_drain++;
      end else begin
        new_epoch_after_drain++;
      end
    end
    frag.answer.entry = EntryW'($urandom());
    if (frag.bound) begin
      frag.answer.result = BindBound;
      frag.answer.epoch  = epoch_now;
    end else begin
      frag.answer.result = gld_bind_result_e'($urandom_range(6, 1));
      frag.answer.epoch  = 1'($urandom());
    end

    token = '0;
    token.kind = TokenHeader;
    token.tag = TagW'($urandom());
    token.bcid = BcidW'($urandom());
    frag.tokens.push_back(token);
    for (int unsigned i = 0; i < records; i++) begin
      token = '0;
      token.kind = TokenRecord;
      token.region = random_region();
      token.tag = frag.tokens[0].tag;
      token.bcid = frag.tokens[0].bcid;
      frag.tokens.push_back(token);
    end
    token = '0;
    token.kind = TokenTrailer;
    token.region.address = RegionAddrW'(records);
    token.tag = frag.tokens[0].tag;
    token.bcid = frag.tokens[0].bcid;
    token.crc_error = ($urandom_range(9) == 0);
    token.truncated = ($urandom_range(9) == 0);
    frag.tokens.push_back(token);
    predict(frag, cfg_epoch[frag.answer.epoch], cam_bank[frag.answer.epoch]);
    return frag;
  endfunction

  // Count contributions
  function automatic void settle(fragment_c frag);
    exact_masked += frag.masked;
    exact_cut += frag.cut;
    exact_dropped += frag.dropped;
    exact_marks += frag.mark;
    frag.done = 1'b1;
    if (frag.bound) begin
      inflight[frag.answer.epoch]--;
    end
  endfunction

  function automatic void advance_head();
    while (head_pos < frags.size() && frags[head_pos].done) begin
      head_pos++;
    end
  endfunction

  // Output check
  function automatic void check_output(gld_token_t token);
    int unsigned k = head_pos;
    fragment_c   frag;
    gld_token_t  expected;
    while (k < frags.size() && (frags[k].done || frags[k].expected.size() == 0)) begin
      k++;
    end
    if (k >= frags.size()) begin
      $error("cycle %0d: unexpected token %p", cycle, token);
      errors++;
      return;
    end
    frag = frags[k];
    expected = frag.expected.pop_front();
    frag.observed++;
    if (token != expected) begin
      $error("cycle %0d: fragment %0d token %p, expected %p", cycle, frag.id, token, expected);
      errors++;
    end
    if (token.kind == TokenRecord) begin
      delivered_records++;
    end
    if (token.kind == TokenHeader) begin
      for (int unsigned j = head_pos; j < k; j++) begin
        if (!frags[j].done) begin
          if (frags[j].bound) begin
            $error("cycle %0d: fragment %0d overtaken by %0d", cycle, frags[j].id, frag.id);
            errors++;
          end
          settle(frags[j]);
        end
      end
    end
    if (token.kind == TokenTrailer) begin
      if (frag.expected.size() != 0) begin
        $error("cycle %0d: fragment %0d trailer early", cycle, frag.id);
        errors++;
      end
      settle(frag);
    end
    advance_head();
  endfunction

  // Monitor
  logic chip_reset_seen = 1'b0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (out_valid && out_ready) begin
        check_output(out_token);
        handshakes++;
        if (handshakes == 1) begin
          first_handshake = cycle;
        end
        last_handshake = cycle;
      end
      if (chip_reset && !chip_reset_seen) begin
        resets_seen++;
      end
      chip_reset_seen <= chip_reset;
      // The CAM answers the index of the cycle before
      if (cam_read_entry !== cam_latest[cam_read_index_last]) begin
        $error("cycle %0d: CAM read of entry %0d %p, expected %p", cycle, cam_read_index_last,
               cam_read_entry, cam_latest[cam_read_index_last]);
        errors++;
      end
      cam_reads++;
      if (cam_load_valid) begin
        // Slot 0 is the oldest write
        for (int unsigned slot = 0; slot < CamStaged; slot++) begin
          if (cam_load.writes[slot].valid && cam_load.writes[slot].chip == ChipW'(Chip)) begin
            cam_latest[cam_load.writes[slot].index] = cam_load.writes[slot].entry;
          end
        end
      end
      dut_masked += counts.regions_masked;
      dut_truncated += counts.regions_truncated;
      dut_dropped += counts.regions_dropped;
      dut_marks += counts.fragment_truncated;
      if (counts.regions_masked > 1) begin
        $error("cycle %0d: %0d regions masked in one cycle", cycle, counts.regions_masked);
        errors++;
      end
    end
  end

  // Stimulus, one decision per cycle at the falling edge
  typedef struct {
    int unsigned   due;
    gld_bind_rsp_t answer;
  } pending_answer_t;

  pending_answer_t answers[$];
  gld_token_t push_queue[$];
  fragment_c push_frag;
  int unsigned gap_left = 0;
  int unsigned last_due = 0;
  int unsigned ready_stall = 0;
  int unsigned reset_left = 0;

  function automatic int unsigned token_gap(gld_token_t token);
    if (mode != ModeLink) begin
      return 0;
    end
    if (token.kind == TokenRecord) begin
      return 1 + (($urandom_range(3) == 0) ? $urandom_range(4) : 0);
    end
    return 3 + (($urandom_range(3) == 0) ? $urandom_range(8) : 0);
  endfunction

  function automatic int unsigned answer_delay();
    if (mode != ModeLink) begin
      return 0;
    end
    case ($urandom_range(
        3
    ))
      0: return $urandom_range(3, 1);
      1: return $urandom_range(10, 4);
      default: return $urandom_range(20, 1);
    endcase
  endfunction

  // A commit: the new epoch's settings and CAM writes, loaded at once and pending until the
  // first header of the new epoch or the drain of the old one
  function automatic void maybe_switch_epoch();
    int unsigned writes;
    if (allow_epoch_switch && $urandom_range(
            7
        ) == 0 && inflight[!epoch_now] == 0 && !commit_pending && !drained_now) begin
      cfg_epoch[!epoch_now] = random_cfg();
      cam_bank[!epoch_now] = cam_bank[epoch_now];
      cam_load = '0;
      cam_load.epoch = !epoch_now;
      writes = $urandom_range(CamStaged);
      for (int unsigned slot = 0; slot < writes; slot++) begin
        cam_load.writes[slot].valid = 1'b1;
        cam_load.writes[slot].chip = ($urandom_range(3) == 0) ? ChipW'($urandom()) : ChipW'(Chip);
        cam_load.writes[slot].index = CamIndexW'($urandom_range(15) * 4 + $urandom_range(1));
        cam_load.writes[slot].entry.valid = ($urandom_range(4) != 0);
        cam_load.writes[slot].entry.address = hot_address[$urandom_range(11)];
        cam_load.writes[slot].entry.mask = HitMapW'($urandom());
        if ($urandom_range(3) == 0) begin
          cam_load.writes[slot].entry.mask = '1;
        end
        if (cam_load.writes[slot].chip == ChipW'(Chip)) begin
          cam_bank[!epoch_now][cam_load.writes[slot].index] = cam_load.writes[slot].entry;
          cam_writes_own++;
        end else begin
          cam_writes_other++;
        end
      end
      cam_load_valid = 1'b1;
      commit_pending = 1'b1;
      drain_delay = ($urandom_range(1) == 0) ? 0 : $urandom_range(40);
      silent_until_drain = ($urandom_range(2) == 0);
      first_bound_seen = 1'b0;
      cam_loads++;
      epoch_now = !epoch_now;
      epoch_switches++;
    end
  endfunction

  // The parser closes its open fragment with a truncated trailer and sends nothing more of it
  function automatic void close_by_reset();
    gld_token_t header = push_frag.tokens[0];
    gld_token_t trailer = push_frag.tokens[push_frag.tokens.size()-1];
    if (push_frag.closed) begin
      return;
    end
    push_frag.closed  = 1'b1;
    trailer.truncated = 1'b1;
    push_frag.tokens  = push_frag.tokens[0:push_frag.records_pushed];
    push_frag.tokens.push_back(trailer);
    push_frag.records = push_frag.records_pushed;
    if (push_queue[0].kind == TokenHeader) begin
      push_queue = '{header, trailer};
    end else begin
      push_queue = '{trailer};
    end
    predict(push_frag, cfg_epoch[push_frag.answer.epoch], cam_bank[push_frag.answer.epoch]);
    repeat (push_frag.observed) void'(push_frag.expected.pop_front());
    fragments_closed++;
  endfunction

  always @(negedge clk) begin
    if (rst_n) begin
      // The old epoch drains some cycles after its last fragment has left the filter
      // The next commit can come one cycle after the drain at the earliest.
      cam_load_valid = 1'b0;
      drained_now = 1'b0;
      if (commit_pending && inflight[!epoch_now] == 0) begin
        if (drain_delay == 0) begin
          commit_pending = 1'b0;
          drained_now = 1'b1;
          drains++;
        end else begin
          drain_delay--;
        end
      end
      cam_read_index_last = cam_read_index;
      cam_read_index = CamIndexW'($urandom());

      // Chip reset in mid-traffic
      if (reset_left != 0) begin
        reset_left--;
        chip_reset = (reset_left != 0);
      end else if (reset_percent_x10 != 0 && $urandom_range(999) < reset_percent_x10) begin
        reset_left = $urandom_range(6, 1);
        chip_reset = 1'b1;
      end

      // Parser tokens. The bind request leaves the parser ahead of the header token, so an
      // answer can come before its header.
      in_valid = 1'b0;
      if (chip_reset && push_queue.size() != 0) begin
        close_by_reset();
      end
      if (gap_left != 0) begin
        gap_left--;
      end else begin
        if (push_queue.size() == 0 && fragments_made < fragments_wanted && !chip_reset) begin
          int unsigned records;
          int unsigned header_gap;
          pending_answer_t pending;
          maybe_switch_epoch();
          if (mode == ModeLong) begin
            records = long_records;
          end else if (mode == ModeBurst) begin
            records = 20;
          end else begin
            case ($urandom_range(
                9
            ))
              0: records = 0;
              1: records = $urandom_range(30, 9);
              default: records = $urandom_range(8, 1);
            endcase
          end
          push_frag = make_fragment(records);
          foreach (push_frag.tokens[i]) begin
            push_queue.push_back(push_frag.tokens[i]);
          end
          fragments_made++;
          frags.push_back(push_frag);
          if (push_frag.bound) begin
            inflight[push_frag.answer.epoch]++;
          end
          header_gap  = (mode == ModeLink) ? $urandom_range(3) : 0;
          pending.due = cycle + 1 + header_gap + answer_delay();
          if (mode == ModeLink && $urandom_range(3) == 0) begin
            pending.due -= $urandom_range(header_gap + 1);
          end
          if (pending.due <= last_due) begin
            pending.due = last_due + 1;
          end
          last_due = pending.due;
          pending.answer = push_frag.answer;
          answers.push_back(pending);
          gap_left = header_gap;
        end
        if (gap_left == 0 && push_queue.size() != 0) begin
          in_token = push_queue.pop_front();
          in_valid = 1'b1;
          if (in_token.kind == TokenRecord) begin
            push_frag.records_pushed++;
            pushed_records++;
          end
          headers_pushed += (in_token.kind == TokenHeader);
          gap_left = token_gap(in_token);
        end
      end

      // Bind answers, in order, one a cycle
      bind_rsp_valid = 1'b0;
      if (answers.size() != 0 && answers[0].due <= cycle + 1) begin
        bind_rsp_valid = 1'b1;
        bind_rsp = answers[0].answer;
        void'(answers.pop_front());
        answers_given++;
        answers_early += (answers_given > headers_pushed);
      end

      // Writer backpressure
      if (ready_stall != 0) begin
        ready_stall--;
        out_ready = 1'b0;
      end else if (ready_percent < 100 && $urandom_range(49) == 0) begin
        ready_stall = $urandom_range(6, 1);
        out_ready   = 1'b0;
      end else begin
        out_ready = ($urandom_range(99) < ready_percent);
      end
    end
  end

  // Segments
  task automatic run_segment(input mode_e segment_mode, input int unsigned fragments,
                             input int unsigned ready, input int unsigned resets_x10,
                             input bit switch_epochs);
    mode = segment_mode;
    ready_percent = ready;
    reset_percent_x10 = resets_x10;
    allow_epoch_switch = switch_epochs;
    fragments_wanted = fragments_made + fragments;
    while (fragments_made != fragments_wanted || push_queue.size() != 0) begin
      @(posedge clk);
    end
    reset_percent_x10 = 0;
    while (reset_left != 0 || chip_reset) begin
      @(posedge clk);
    end
    drain();
  endtask

  // Wait until everything queued has left, then every unbound fragment has settled
  task automatic drain();
    ready_percent = 100;
    while (answers.size() != 0) begin
      @(posedge clk);
    end
    repeat (60) @(posedge clk);
    foreach (frags[k]) begin
      if (!frags[k].done) begin
        if (frags[k].bound) begin
          $error("fragment %0d still expects %0d tokens", frags[k].id, frags[k].expected.size());
          errors++;
          frags[k].done = 1'b1;
        end else begin
          settle(frags[k]);
        end
      end
    end
    advance_head();
    check_counts();
  endtask

  task automatic check_count(string name, longint unsigned actual, longint unsigned expected);
    if (actual != expected) begin
      $error("%s: %0d, expected %0d", name, actual, expected);
      errors++;
    end
  endtask

  task automatic check_counts();
    check_count("regions masked", dut_masked, exact_masked);
    check_count("regions dropped", dut_dropped, exact_dropped);
    check_count("fragments marked", dut_marks, exact_marks);
    check_count("regions truncated", dut_truncated, exact_cut);
    if (pushed_records != delivered_records + dut_masked + dut_truncated + dut_dropped) begin
      $error("regions: %0d pushed, %0d kept, %0d masked, %0d truncated, %0d dropped",
             pushed_records, delivered_records, dut_masked, dut_truncated, dut_dropped);
      errors++;
    end
  endtask

  initial begin
    if (!$value$plusargs("max_cycles=%d", max_cycles)) begin
      max_cycles = 400000;
    end
    cfg_epoch[0] = CfgReset;
    cfg_epoch[1] = CfgReset;
    foreach (cam_latest[e]) begin
      cam_latest[e]  = '0;
      cam_bank[0][e] = '0;
      cam_bank[1][e] = '0;
    end
    foreach (hot_address[i]) begin
      hot_address[i] = {1'b1, (RegionAddrW - 1)'($urandom())};
    end
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Random fragments and answers, settings switching between the banks
    cfg_epoch[0] = random_cfg();
    cfg_epoch[1] = random_cfg();
    run_segment(ModeLink, 400, 100, 0, 1'b1);
    run_segment(ModeLink, 400, 80, 0, 1'b1);

    // One token a cycle with answers on time and no backpressure
    cfg_epoch[0].tot_threshold = '0;
    cfg_epoch[0].region_cap = 12'd4095;
    cfg_epoch[1] = cfg_epoch[0];
    bound_percent = 100;
    hot_percent = 0;
    handshakes = 0;
    run_segment(ModeBurst, 6, 100, 0, 1'b0);
    if (handshakes != 6 * 22 || last_handshake - first_handshake + 1 != handshakes) begin
      $error("burst: %0d tokens over %0d cycles", handshakes, last_handshake - first_handshake + 1);
      errors++;
    end

    // Cap of 4095 on a longer fragment
    long_records = 4100;
    run_segment(ModeLong, 1, 100, 0, 1'b0);
    long_records = 4095;
    run_segment(ModeLong, 1, 100, 0, 1'b0);

    // Chip resets in mid-fragment: the parser closes its fragment and the filter carries on
    bound_percent = 75;
    hot_percent   = 50;
    cfg_epoch[0]  = random_cfg();
    cfg_epoch[1]  = random_cfg();
    run_segment(ModeLink, 600, 85, 8, 1'b1);
    run_segment(ModeLink, 300, 100, 0, 1'b1);

    foreach (frags[k]) begin
      cuts_seen += (frags[k].cut != 0);
      masks_seen += (frags[k].masked != 0);
    end
    $display("fragments %0d, records %0d kept %0d masked %0d truncated %0d dropped %0d",
             frags.size(), pushed_records, delivered_records, dut_masked, dut_truncated,
             dut_dropped);
    $display(
        "chip resets %0d, fragments closed %0d, epoch switches %0d, fragments cut %0d, masked %0d",
        resets_seen, fragments_closed, epoch_switches, cuts_seen, masks_seen);
    $display("answers before their header %0d", answers_early);
    $display("CAM loads %0d, writes %0d own %0d other, reads %0d, records cleared %0d emptied %0d",
             cam_loads, cam_writes_own, cam_writes_other, cam_reads, cam_cleared_records,
             cam_emptied_records);
    $display("drains %0d, first new-epoch fragment before the drain %0d, after it %0d", drains,
             new_epoch_before_drain, new_epoch_after_drain);
    if (resets_seen == 0 || fragments_closed == 0 || epoch_switches < 4 || cuts_seen == 0 ||
        answers_early == 0 || masks_seen == 0 || cam_writes_own == 0 || cam_writes_other == 0 ||
        cam_cleared_records == 0 || cam_emptied_records == 0 || new_epoch_before_drain == 0 ||
        new_epoch_after_drain == 0) begin
      $error("a planned case never ran");
      errors++;
    end
    if (errors != 0) begin
      $fatal(1, "%0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
