// ECC_INJECT swept around fragment headers in traffic on both uplinks

// Every buffer word stored, as the SRAM write log and the macros show it,
// sorted by the fragment it belongs to
typedef struct {
  longint      stored_on;
  int          address;
  int unsigned lanes[4];
  logic [15:0] check;
  int          chip;
  int unsigned l1id;
  int          index;
  int          payload;
  bit          full;
} sweep_store_t;

// Buffer words that the fragments sent will store, by their lanes. A
// partial last word is known only by its first payload words.
typedef struct {
  int          chip;
  int unsigned l1id;
  int          index;
  int          payload;
  int          lanes_valid;
  int unsigned lanes[4];
} sweep_expected_t;

typedef struct {
  int unsigned value;
  longint      written;
  gld_fragment target;
  int          offset_goal;
  longint      flip_edge;
  int          flip_store;
  int          partial_before;
  bit          full_on_write;
  longint      clear_seen;
  bit          closed;
  bit          cancelled;
} sweep_arm_t;

sweep_store_t    sweep_stores[$];
sweep_expected_t sweep_expected[$];
sweep_arm_t      sweep_arms[$];
int              sweep_built_seen[NumChips];

// Traffic controls
bit          sweep_traffic_on;
bit          sweep_traffic_idle = 1;
bit          sweep_short_only;
int          sweep_request_chip = -1;
int          sweep_request_words;
gld_fragment sweep_request_fragment;

// The buffer code, learned from the words stored before the first arm. The
// code is linear, so the check bits of each codeword are the XOR of one
// 8-bit column per set data bit and a constant (column 64). A basis in
// echelon form over the data bits and a constant one is kept per codeword.
bit [64:0] sweep_basis[2][65];
bit [7:0]  sweep_basis_check[2][65];
bit        sweep_basis_valid[2][65];
int        sweep_rank[2];
bit [7:0]  sweep_column[2][65];
bit        sweep_code_known;

function automatic bit [63:0] sweep_codeword_data(logic [127:0] word, int k);
  bit [63:0] data;
  for (int i = 0; i < 64; i++) data[i] = word[2*i+k];
  return data;
endfunction

function automatic bit [7:0] sweep_encode(int k, bit [63:0] data);
  bit [7:0] check = sweep_column[k][64];
  for (int i = 0; i < 64; i++) if (data[i]) check ^= sweep_column[k][i];
  return check;
endfunction

function automatic void sweep_learn(int k, bit [63:0] data, bit [7:0] check);
  bit [64:0] row = {1'b1, data};
  for (int p = 64; p >= 0; p--) begin
    if (!row[p]) continue;
    if (!sweep_basis_valid[k][p]) begin
      sweep_basis[k][p] = row;
      sweep_basis_check[k][p] = check;
      sweep_basis_valid[k][p] = 1;
      sweep_rank[k]++;
      return;
    end
    row ^= sweep_basis[k][p];
    check ^= sweep_basis_check[k][p];
  end
  if (check != 0)
    tb_error($sformatf("ecc_inject_sweep: stored check bits of codeword %0d are not a linear code of its data", k));
endfunction

function automatic void sweep_solve();
  for (int k = 0; k < 2; k++) begin
    for (int p = 0; p <= 64; p++) begin
      bit [7:0] column = sweep_basis_check[k][p];
      for (int q = 0; q < p; q++) if (sweep_basis[k][p][q]) column ^= sweep_column[k][q];
      sweep_column[k][p] = column;
    end
  end
  sweep_code_known = 1;
endfunction

// Payload words of a fragment as the uplink carries them, every record kept
function automatic void sweep_payload(gld_fragment f, ref int unsigned words[$]);
  int unsigned current = 0;
  int position = 0;
  words.delete();
  foreach (f.records[r]) begin
    bit [54:0] stream = '0;
    int length = 23;
    stream[14:0] = f.records[r].address[14:0];
    stream[22:15] = f.records[r].hitmap[7:0];
    for (int p = 0; p < 8; p++) begin
      if (f.records[r].hitmap[p]) begin
        stream[length+:4] = f.records[r].tots[4*p+:4];
        length += 4;
      end
    end
    for (int i = 0; i < length; i++) begin
      current[position] = stream[i];
      position++;
      if (position == 32) begin
        words.push_back(current);
        current = 0;
        position = 0;
      end
    end
  end
  if (position > 0) words.push_back(current);
endfunction

function automatic void sweep_register_built();
  foreach (chips[c]) begin
    while (sweep_built_seen[c] < chips[c].built.size()) begin
      gld_fragment f = chips[c].built[sweep_built_seen[c]];
      int unsigned words[$];
      sweep_built_seen[c]++;
      sweep_payload(f, words);
      for (int j = 0; 4 * j < words.size(); j++) begin
        sweep_expected_t e;
        e.chip = c;
        e.l1id = f.l1id;
        e.index = j;
        e.payload = words.size();
        e.lanes_valid = words.size() - 4 * j < 4 ? words.size() - 4 * j : 4;
        e.lanes = '{default: 0};
        for (int l = 0; l < e.lanes_valid; l++) e.lanes[l] = words[4*j+l];
        sweep_expected.push_back(e);
      end
    end
  end
endfunction

// A full word by all its lanes. A partial last word by its first lanes,
// taking the longest match, since a padded last payload word often holds
// only a few bits and can match the last word of another fragment.
function automatic int sweep_match(int unsigned lanes[4]);
  int best = -1;
  foreach (sweep_expected[i]) begin
    bit same = 1;
    for (int l = 0; l < sweep_expected[i].lanes_valid; l++) same &= sweep_expected[i].lanes[l] == lanes[l];
    if (!same) continue;
    if (sweep_expected[i].lanes_valid == 4) return i;
    if (best < 0 || sweep_expected[i].lanes_valid > sweep_expected[best].lanes_valid) best = i;
  end
  return best;
endfunction

function automatic string sweep_store_name(int index);
  sweep_store_t s = sweep_stores[index];
  if (s.chip < 0) return $sformatf("buffer word %0d (no fragment sent)", s.address);
  return $sformatf("buffer word %0d (%s word %0d of chip %0d's fragment of %0d payload words, L1 ID 0x%08h)",
                   s.address, s.full ? "full" : "partial last", s.index, s.chip, s.payload, s.l1id);
endfunction

function automatic bit [7:0] sweep_arm_mask(int unsigned value);
  bit [7:0] mask = '0;
  mask[value[2:0]] = 1'b1;
  if (value[9]) mask[(value[2:0]+1)%8] = 1'b1;
  return mask;
endfunction

// The arm that still waits for its word, or -1
function automatic int sweep_open_arm();
  if (sweep_arms.size() == 0) return -1;
  if (sweep_arms[$].closed || sweep_arms[$].flip_edge >= 0) return -1;
  return sweep_arms.size() - 1;
endfunction

// A buffer word stored on `store_edge`: which fragment it holds, whether it is the
// word the open arm flips, and whether its check bits say so
function automatic void sweep_stored(int address, longint store_edge);
  sweep_store_t s;
  logic [127:0] word = buffer_peek(address);
  logic [31:0] row = `GLD_ECC_CHECK.peek(10'(address >> 1));
  int found, arm, index;
  bit [7:0] expected[2] = '{8'h0, 8'h0};
  bit [7:0] syndrome[2];
  s.stored_on = store_edge;
  s.address = address;
  buffer_lanes(word, s.lanes);
  s.check = address[0] ? row[31:16] : row[15:0];
  found = sweep_match(s.lanes);
  s.chip = -1;
  if (found >= 0) begin
    s.chip = sweep_expected[found].chip;
    s.l1id = sweep_expected[found].l1id;
    s.index = sweep_expected[found].index;
    s.payload = sweep_expected[found].payload;
    s.full = sweep_expected[found].lanes_valid == 4;
    sweep_expected.delete(found);
  end
  sweep_stores.push_back(s);
  index = sweep_stores.size() - 1;
  if (found < 0)
    tb_error($sformatf("cycle %0d: buffer word %0d stored on edge %0d (0x%08h 0x%08h 0x%08h 0x%08h) holds no word of a fragment sent",
                       cycle, address, store_edge, s.lanes[0], s.lanes[1], s.lanes[2], s.lanes[3]));

  // The word the open arm must flip, the first full word stored on or after
  // the edge after the write. The model learns of it through the usual watch.
  arm = sweep_open_arm();
  if (arm >= 0 && store_edge == sweep_arms[arm].written && s.full) sweep_arms[arm].full_on_write = 1;
  if (arm >= 0 && store_edge > sweep_arms[arm].written && s.chip >= 0) begin
    if (!s.full) begin
      sweep_arms[arm].partial_before++;
    end else begin
      ecc_flip_t f;
      int unsigned value = sweep_arms[arm].value;
      int codeword = value[8];
      sweep_arms[arm].flip_edge = store_edge;
      sweep_arms[arm].flip_store = index;
      expected[codeword] = sweep_arm_mask(value);
      f.target = EccBuffer;
      f.address = address;
      f.count = '{0, 0};
      f.count[codeword] = value[9] ? 2 : 1;
      f.position[codeword][0] = BufferDataBits + value[2:0];
      f.position[codeword][1] = BufferDataBits + (value[2:0] + 1) % 8;
      f.cycle = store_edge;
      f.partial = 0;
      f.full = 1;
      f.stored = s.lanes;
      `GLD_ECC_DATA0.watch(11'(address));
      ecc_pending.push_back(f);
    end
  end

  // Before the first arm every word is clean and teaches the code
  if (!sweep_code_known) begin
    if (sweep_arms.size() != 0) return;
    for (int k = 0; k < 2; k++) sweep_learn(k, sweep_codeword_data(word, k), s.check[8*k+:8]);
    if (sweep_rank[0] == 65 && sweep_rank[1] == 65) sweep_solve();
    return;
  end
  for (int k = 0; k < 2; k++) syndrome[k] = s.check[8*k+:8] ^ sweep_encode(k, sweep_codeword_data(word, k));
  if (syndrome[0] != expected[0] || syndrome[1] != expected[1])
    tb_error($sformatf("cycle %0d: %s stored on edge %0d with check bits off by 0x%02h in codeword 0 and 0x%02h in codeword 1, expected 0x%02h and 0x%02h%s",
                       cycle, sweep_store_name(index), store_edge, syndrome[0], syndrome[1], expected[0], expected[1],
                       sweep_arms.size() == 0 ? "" :
                       $sformatf(", last arm 0x%08h written on edge %0d", sweep_arms[$].value, sweep_arms[$].written)));
endfunction

// Runs just after the testbench's own sample phase, so it sees the
// accesses of the edge before
task automatic sweep_monitor();
  forever begin
    int address;
    @(negedge clk);
    #5.2;
    sweep_register_built();
    while (`GLD_ECC_DATA0.write_log.size() > 0) begin
      address = `GLD_ECC_DATA0.write_log.pop_front();
      void'(`GLD_ECC_DATA0.write_mask_log.pop_front());
      sweep_stored(address, cycle - 1);
    end
  end
endtask

// Records and hits per record for `words` payload words
function automatic void sweep_size(int chip, int words);
  int regions[$], hits[$], pick;
  chips[chip].fixed_regions = 0;
  chips[chip].fixed_hits = 1;
  if (words == 0) return;
  for (int r = 1; r <= 16; r++)
    for (int h = 1; h <= 8; h++)
      if ((r * (23 + 4 * h) + 31) / 32 == words) begin
        regions.push_back(r);
        hits.push_back(h);
      end
  pick = $urandom_range(regions.size() - 1);
  chips[chip].fixed_regions = regions[pick];
  chips[chip].fixed_hits = hits[pick];
endfunction

// One trigger at a time: a main chip with 1 to 13 payload words, the others
// empty or short
task automatic sweep_traffic();
  forever begin
    int main, words;
    bit requested;
    if (!sweep_traffic_on) begin
      sweep_traffic_idle = 1;
      @(posedge clk);
      continue;
    end
    sweep_traffic_idle = 0;
    requested = sweep_request_chip >= 0 && sweep_request_fragment == null;
    main = requested ? sweep_request_chip : $urandom_range(NumChips - 1);
    words = requested ? sweep_request_words : uniform(1, 13);
    if (sweep_short_only) words = uniform(1, 3);
    foreach (chips[c]) sweep_size(c, c == main ? words : $urandom_range(1) ? 0 : uniform(1, 3));
    trig.start(1);
    while (trig.remaining > 0) @(posedge clk);
    if (requested) sweep_request_fragment = chips[main].pending[$];
  end
endtask

task automatic sweep_pause();
  sweep_traffic_on = 0;
  @(posedge clk);
  while (!sweep_traffic_idle) @(posedge clk);
endtask

// The edge of a fragment's header. Once its header block is on the link it
// is known. Before that, where the fragment is the chip's next, the chip's
// link is stepped ahead: a block goes on whenever fewer than 16 bits are
// left, and the header's last bit leaves in the fourth or fifth word after.
// Otherwise the header is guessed from when the chip can start it.
function automatic longint sweep_header_edge(int chip, gld_fragment f);
  gld_fragment next;
  longint header, start;
  int bits = chips[chip].bit_count;
  int queued = chips[chip].blocks.size();
  if (f.header_cycle >= 0) return f.header_cycle;
  header = chips[chip].next_header_edge(cycle, next);
  if (next == f) return header;
  if (chips[chip].pending.size() > 0 && chips[chip].pending[0] == f && chips[chip].readback_queue.size() == 0) begin
    for (longint t = cycle + 1; t < cycle + 400; t++) begin
      if (bits < 16) begin
        if (queued == 0 && t >= f.ready) return t + (bits + 65) / 16;
        if (queued > 0) queued--;
        bits += 66;
      end
      bits -= 16;
    end
  end
  start = cycle + (chips[chip].blocks.size() * 66 + chips[chip].bit_count) / 16;
  if (f.ready > start) start = f.ready;
  return start + 5;
endfunction

function automatic int unsigned sweep_fields(bit double_flip);
  return (double_flip << 9) | ($urandom_range(1) << 8) | $urandom_range(7);
endfunction

task automatic sweep_write_arm(int unsigned value, gld_fragment target, int offset);
  sweep_arm_t a;
  int id = apb.post(1, RegEccInject, value, 'hF);
  apb.wait_done(id);
  a.value = value;
  a.written = apb.done_cycle[id];
  a.target = target;
  a.offset_goal = offset;
  a.flip_edge = -1;
  a.flip_store = -1;
  a.partial_before = 0;
  a.full_on_write = 0;
  a.clear_seen = -1;
  a.closed = 0;
  a.cancelled = 0;
  sweep_arms.push_back(a);
endtask

// One read of ECC_INJECT against the last arm. ARMED read clear on edge r
// was cleared on edge r - 1 or earlier, so its full word was stored by then.
// A read up to two edges after that store may still show it set, and a later
// one must not.
task automatic sweep_poll(output bit armed);
  int arm = sweep_arms.size() - 1;
  int id = apb.post(0, RegEccInject, 0, 0);
  int unsigned value;
  longint read_edge;
  apb.wait_done(id);
  value = apb.read_data[id];
  read_edge = apb.done_cycle[id];
  armed = value[16];
  if ((value & 32'hFFFE_FFFF) != (sweep_arms[arm].value & 32'hFFFE_FFFF))
    tb_error($sformatf("cycle %0d: ECC_INJECT reads 0x%08h after 0x%08h was written", cycle, value,
                       sweep_arms[arm].value));
  if (sweep_arms[arm].closed) return;
  if (!armed) begin
    sweep_arms[arm].clear_seen = read_edge;
    sweep_arms[arm].closed = 1;
    gm_ecc_self_cleared(0, 1);
    if (sweep_arms[arm].flip_edge < 0 || sweep_arms[arm].flip_edge >= read_edge)
      tb_error($sformatf("cycle %0d: arm %0d (0x%08h written on edge %0d) read with ARMED clear on edge %0d, with %0d partial last words and no full buffer word stored since the write",
                         cycle, arm, sweep_arms[arm].value, sweep_arms[arm].written, read_edge,
                         sweep_arms[arm].partial_before));
  end else if (sweep_arms[arm].flip_edge >= 0 && read_edge - sweep_arms[arm].flip_edge >= 3) begin
    sweep_arms[arm].closed = 1;
    tb_error($sformatf("cycle %0d: arm %0d (0x%08h written on edge %0d) still reads ARMED on edge %0d, although %s was stored on edge %0d",
                       cycle, arm, sweep_arms[arm].value, sweep_arms[arm].written, read_edge,
                       sweep_store_name(sweep_arms[arm].flip_store), sweep_arms[arm].flip_edge));
  end
endtask

task automatic sweep_wait_clear(int limit = 20000);
  int arm = sweep_arms.size() - 1;
  longint start = cycle;
  bit armed;
  forever begin
    sweep_poll(armed);
    if (sweep_arms[arm].closed) break;
    if (cycle - start > limit) begin
      tb_error($sformatf("arm %0d (0x%08h) still armed %0d cycles after its write, %0d partial last words stored since",
                         arm, sweep_arms[arm].value, limit, sweep_arms[arm].partial_before));
      sweep_arms[arm].closed = 1;
      break;
    end
    wait_cycles(uniform(0, 3));
  end
  if (sweep_arms[arm].flip_store >= 0)
    $display("ecc_inject_sweep: arm %0d 0x%08h written on edge %0d, %0d partial last words passed over, flip due in %s on edge %0d, ARMED clear by edge %0d",
             arm, sweep_arms[arm].value, sweep_arms[arm].written, sweep_arms[arm].partial_before,
             sweep_store_name(sweep_arms[arm].flip_store), sweep_arms[arm].flip_edge, sweep_arms[arm].clear_seen);
endtask

// An arm written at `offset` edges from the header of a fragment of 1 to 13
// payload words on a random chip
task automatic sweep_arm_near_header(int arm_index);
  int chip = $urandom_range(NumChips - 1);
  int offset = int'(uniform(0, 35)) - 8;
  int unsigned value = (1 << 16) | sweep_fields(arm_index % 6 == 3);
  gld_fragment target;
  sweep_request_fragment = null;
  sweep_request_words = uniform(1, 13);
  sweep_request_chip = chip;
  while (sweep_request_fragment == null) @(posedge clk);
  target = sweep_request_fragment;
  sweep_request_chip = -1;
  sweep_request_fragment = null;
  while (cycle + 2 < sweep_header_edge(chip, target) + offset) @(posedge clk);
  sweep_write_arm(value, target, offset);
  sweep_wait_clear();
endtask

// An arm written with the block empty, then only fragments of one to three
// payload words. ARMED must stay set. The arm is then left for the traffic
// that follows, or cancelled.
task automatic sweep_partial_only(bit cancel);
  int unsigned value = (1 << 16) | sweep_fields(0);
  int arm;
  longint accepts;
  bit armed;
  sweep_write_arm(value, null, 0);
  arm = sweep_arms.size() - 1;
  sweep_short_only = 1;
  accepts = trig.accepts_sent;
  sweep_traffic_on = 1;
  while (trig.accepts_sent < accepts + 4) begin
    sweep_poll(armed);
    wait_cycles(uniform(0, 3));
  end
  sweep_pause();
  sweep_short_only = 0;
  drain();
  sweep_poll(armed);
  if (sweep_arms[arm].partial_before == 0)
    tb_error($sformatf("arm %0d: no partial last word was stored after it", arm));
  if (armed)
    $display("ecc_inject_sweep: arm %0d 0x%08h written on edge %0d still armed on edge %0d after %0d partial last words",
             arm, value, sweep_arms[arm].written, cycle, sweep_arms[arm].partial_before);
  if (sweep_arms[arm].closed) return;
  if (!cancel) begin
    uplinks_random(70, 60);
    sweep_traffic_on = 1;
    sweep_wait_clear();
    return;
  end
  // The block is empty, so no word can take the flip on the edge of the cancel
  reg_write(RegEccInject, value & ~(1 << 16));
  sweep_arms[arm].closed = 1;
  sweep_arms[arm].cancelled = 1;
  expect_register(RegEccInject, 32'hFFFF_FFFF, value & ~(1 << 16), "ECC_INJECT after the cancel");
  $display("ecc_inject_sweep: arm %0d cancelled, %0d partial last words stored since its write", arm,
           sweep_arms[arm].partial_before);
endtask

// An error at the end of the test, shown even past the print limit, since
// the errors of the traffic can use it up
function automatic void sweep_end_error(string text);
  if (error_count >= error_print_limit) $display("ERROR: %s", text);
  tb_error(text);
endfunction

// The sorting of stored words against the model, once every event is out.
// Partial last words are compared by kind only, because short ones of two
// fragments can be equal.
function automatic void sweep_check_sorting();
  int checked = 0;
  foreach (sweep_stores[i]) begin
    int unsigned id;
    int uplink;
    int place;
    if (sweep_stores[i].chip < 0) continue;
    place = gm_ecc_buffer_place(sweep_stores[i].lanes, id, uplink);
    checked++;
    if (place != (sweep_stores[i].full ? 1 : 2) || (sweep_stores[i].full && id != sweep_stores[i].l1id))
      tb_error($sformatf("%s stored on edge %0d: the model finds it %s of L1 ID 0x%08h", sweep_store_name(i),
                         sweep_stores[i].stored_on,
                         place == 1 ? "a full word" : place == 2 ? "a partial last word" : "in no event", id));
  end
  $display("ecc_inject_sweep: %0d stored buffer words sorted as the model sorts them", checked);
endfunction

// ECC_INJECT in traffic: about 25 arms, each written once the one before has
// cleared, at -8 to 27 edges from the header of a fragment of 1 to 13
// payload words, mostly single flips and every sixth a double. Which word
// takes each flip is worked out from the SRAM write log: every stored word is
// sorted by its lanes into the fragments the chips sent, and the first full
// word after the write is the one. It is handed to the model by the usual
// watch, and the check bits that the macro holds must differ from the
// learned code in exactly that word and the named bits. Two arms are written
// with the block empty and followed by short fragments only: one is left for
// the traffic after, the other cancelled at the end. The map changes halfway.
task automatic test_ecc_inject_sweep();
  int arms = 25;
  int unsigned maps[2] = '{32'hAAAA, 32'h0000};
  int offsets[int];
  int singles = 0, doubles = 0, cancelled = 0, passed_over = 0, near_partial = 0, on_write = 0, next_edge = 0;
  int on_plan = 0;
  int unsigned corrected, uncorrectable;
  int corrupted_expected[NumChips];
  int unsigned corrupted_events[int unsigned];
  longint corrupted_seen = 0;
  longint start;
  string histogram = "";
  void'($value$plusargs("inject_arms=%d", arms));
  bring_up();
  if ($urandom_range(1)) maps = '{32'h0000, 32'hAAAA};
  set_map(maps[0]);
  uplinks_random(70, 60);
  ecc_follow_singles = 1;
  `GLD_ECC_DATA0.set_write_log(1);
  fork
    sweep_monitor();
    sweep_traffic();
  join_none

  // Clean traffic until the code is known
  sweep_traffic_on = 1;
  start = cycle;
  while ((!sweep_code_known || cycle - start < 1000) && cycle - start < 40000) wait_cycles(10);
  if (!sweep_code_known) begin
    tb_error($sformatf("ecc_inject_sweep: buffer code not learned, ranks %0d and %0d of 65", sweep_rank[0],
                       sweep_rank[1]));
    return;
  end
  $display("ecc_inject_sweep: buffer code learned from %0d stored words, map 0x%04h", sweep_stores.size(), maps[0]);

  for (int k = 0; k < arms; k++) begin
    if (k == arms / 2) begin
      sweep_pause();
      drain();
      set_map(maps[1]);
      $display("ecc_inject_sweep: map 0x%04h from arm %0d", maps[1], k);
      sweep_partial_only(0);
      continue;
    end
    sweep_traffic_on = 1;
    sweep_arm_near_header(k);
  end
  sweep_pause();
  drain();
  sweep_partial_only(1);
  ecc_end();

  // Every arm that cleared is counted once
  foreach (sweep_arms[i]) begin
    sweep_arm_t a = sweep_arms[i];
    cancelled += a.cancelled;
    if (a.clear_seen < 0) continue;
    if (a.value[9]) doubles++;
    else singles++;
    passed_over += a.partial_before > 0;
    on_write += a.full_on_write;
    next_edge += a.flip_edge == a.written + 1;
    if (a.value[9] && a.flip_store >= 0) begin
      sweep_store_t s = sweep_stores[a.flip_store];
      if (!corrupted_events.exists(s.l1id) || !corrupted_events[s.l1id][s.chip]) corrupted_expected[s.chip]++;
      if (!corrupted_events.exists(s.l1id)) corrupted_events[s.l1id] = 0;
      corrupted_events[s.l1id][s.chip] = 1'b1;
    end
    if (a.target != null) begin
      int offset = int'(a.written - a.target.header_cycle);
      offsets[offset] = offsets.exists(offset) ? offsets[offset] + 1 : 1;
      on_plan += offset == a.offset_goal;
      if (a.flip_store >= 0 && a.partial_before > 0) near_partial++;
    end
  end
  reg_read(RegEccCorrected, corrected);
  reg_read(RegEccUncorrectable, uncorrectable);
  $display("ecc_inject_sweep: %0d arms, %0d single and %0d double cleared, %0d cancelled, %0d passed over partial last words; ECC_CORRECTED %0d ECC_UNCORRECTABLE %0d",
           sweep_arms.size(), singles, doubles, cancelled, passed_over, corrected, uncorrectable);
  if (corrected < singles)
    sweep_end_error($sformatf("ECC_CORRECTED %0d with %0d single arms cleared: %0d cleared and never counted",
                              corrected, singles, singles - corrected));
  if (corrected > singles)
    sweep_end_error($sformatf("ECC_CORRECTED %0d with %0d single arms cleared: %0d counted without an arm",
                              corrected, singles, corrected - singles));
  if (uncorrectable != doubles)
    sweep_end_error($sformatf("ECC_UNCORRECTABLE %0d with %0d double arms cleared", uncorrectable, doubles));

  // Double flips: the chip's trailer bit and FRAGMENTS_CORRUPTED
  foreach (boards[u]) corrupted_seen += boards[u].corrupted_trailers;
  if (corrupted_seen != corrupted_events.size())
    sweep_end_error($sformatf("%0d event trailers with a corrupted bit, expected %0d", corrupted_seen,
                              corrupted_events.size()));
  for (int c = 0; c < NumChips; c++) begin
    int unsigned value;
    reg_read(RegChipCounters + 'h80 * c + 4 * CntFragmentsCorrupted, value);
    if (value != corrupted_expected[c])
      sweep_end_error($sformatf("chip %0d FRAGMENTS_CORRUPTED %0d, expected %0d", c, value, corrupted_expected[c]));
  end
  if (doubles == 0) sweep_end_error("no double arm cleared");
  sweep_check_sorting();

  foreach (offsets[o]) histogram = {histogram, $sformatf(" %0d:%0d", o, offsets[o])};
  $display("ecc_inject_sweep: arm offsets from the target header (edges:arms):%s, %0d at the planned offset",
           histogram, on_plan);
  $display("ecc_inject_sweep: %0d of the arms near a header had partial last words stored before their flip",
           near_partial);
  $display("ecc_inject_sweep: %0d arms saw a full word stored on the edge of their write, %0d had theirs on the edge after",
           on_write, next_edge);
  expect_events_on(2'b11, "ECC_INJECT sweep");
endtask
