// Error correction tests: upsets flipped in the SRAM macro models

// Storage layout of the codes, the one place that knows it. A buffer word
// is the two 2048x64 data macros (bits 63:0 and 127:64) and 16 check bits in
// the 1024x32 check macro, two words to a row with the even word in bits
// 15:0. Codeword k holds the data bits whose index is k modulo 2 and check
// bits 8k to 8k+7 of the word's half row. A link entry and a returned-page
// FIFO entry are codewords in the low bits of their 512x16 macros, with the
// page in bits 8:0. A descriptor is one codeword of 132 data and 9 check bits
// in the low 141 bits of four 256x32 slices and one 256x16 slice, which hold
// bits 31:0 to 127:96 and 143:128 of the word, at address 4 x entry + chip.
`define GLD_ECC_DATA0 tb.dut.u_frag_buffer.u_storage.gen_2048x128.gen_slice[0].u_macro.u_core
`define GLD_ECC_DATA1 tb.dut.u_frag_buffer.u_storage.gen_2048x128.gen_slice[1].u_macro.u_core
`define GLD_ECC_CHECK tb.dut.u_frag_buffer.u_check.gen_2048x16.u_macro.u_core
`define GLD_ECC_LINK tb.dut.u_frag_buffer.u_link_table.gen_512x16.u_macro.u_core
`define GLD_ECC_FIFO tb.dut.u_frag_buffer.u_page_alloc.u_returned_pages.gen_512x16.u_macro.u_core
`define GLD_ECC_DESC(s) tb.dut.u_frag_buffer.u_desc_store.u_descriptors.gen_256xwide.gen_slice[s].u_macro.u_core
`define GLD_ECC_DESC_NARROW tb.dut.u_frag_buffer.u_desc_store.u_descriptors.gen_256xwide.gen_narrow.u_macro.u_core

localparam int EccBuffer = 0;
localparam int EccLink = 1;
localparam int EccFifo = 2;
localparam int EccDescriptor = 3;
localparam int EccTargets = 4;

localparam int EccCodeBits[EccTargets] = '{72, 16, 14, 141};
localparam int EccCodewords[EccTargets] = '{2, 1, 1, 1};
localparam int EccWords[EccTargets] = '{2048, 512, 512, 256};
// ECC_ERROR_INFO array numbers, -1 where a double error is not fatal
localparam int EccInfoArray[EccTargets] = '{-1, 1, 2, 0};
localparam int BufferDataBits = 64;
localparam int WordsPerPage = 4;

function automatic string ecc_target_name(int target);
  case (target)
    EccBuffer: return "buffer word";
    EccLink: return "link entry";
    EccFifo: return "returned-page FIFO entry";
    default: return "descriptor";
  endcase
endfunction

// A flip: up to two positions in each codeword. In a buffer codeword,
// positions 0 to 63 are its data bits and 64 to 71 its check bits. Elsewhere
// a position is the column of the macro word (the 256x16 slice of a
// descriptor starts at 128). A test that knows its fragment sizes sets
// partial on a flip of a fragment's partial last word, which must never be
// read. Full marks a buffer word picked as a full word of its fragment.
typedef struct {
  int          target;
  int          address;
  int          count[2];
  int          position[2][2];
  longint      cycle;
  int unsigned stored[4];
  bit          partial;
  bit          full;
} ecc_flip_t;

ecc_flip_t ecc_pending[$];

// Buffer flips that left the watch list, read or written again. Where a
// word lay in its fragment is known only once its event is out, so
// ecc_settle sorts them with the model.
typedef struct {
  ecc_flip_t flip;
  bit        read;
  bit        counted;
  longint    cycle;
} ecc_buffer_fate_t;
ecc_buffer_fate_t ecc_buffer_fates[$];

// Buffer flips that lay in a partial last word, all and those with a
// double error, set by ecc_settle
int     ecc_partial_flips;
int     ecc_partial_doubles;

// Counts known when the word is read, and the link entries, whose decode
// counts only where the chain goes on, which the model tells once their
// event is out
longint ecc_corrected_base;
longint ecc_uncorrectable_base;
int     ecc_link_ids[$];
bit     ecc_link_double[$];

// Flipped link entries that counted, all and double, set by ecc_settle
int     ecc_links_decoded;
int     ecc_link_doubles_decoded;

// Fatal errors in read order, with the link entry's model id or -1, and
// the place of the first later one read after this one's event went out
typedef struct {
  int target;
  int address;
  int link_id;
  int out_by;
} ecc_fatal_t;
ecc_fatal_t ecc_fatals[$];

// Values that ECC_ERROR_INFO may hold at the end of the test
int unsigned ecc_info_allowed[$];

int     ecc_flips_read[EccTargets];
int     ecc_flips_made[EccTargets];
int     ecc_doubles_read[EccTargets];
int     ecc_overwritten;
bit     ecc_overwrite_allowed;

// Also hand corrected buffer words and descriptors to the model, which tells
// which uplink's event took each of them
bit     ecc_follow_singles;

// Kinds of the model's followed errors, as numbered in the model
localparam int FollowedDoubleBuffer = 0;
localparam int FollowedDoubleDescriptor = 2;
localparam int FollowedSingleBuffer = 4;
localparam int FollowedSingleDescriptor = 5;

// Words as the uplink takes them, lane l is bits 32l+31:32l
function automatic logic [127:0] buffer_peek(int address);
  return {`GLD_ECC_DATA1.peek(11'(address)), `GLD_ECC_DATA0.peek(11'(address))};
endfunction

function automatic void buffer_lanes(logic [127:0] word, output int unsigned lanes[4]);
  for (int l = 0; l < 4; l++) lanes[l] = word[32*l+:32];
endfunction

// The lanes a buffer word was written with. A flip not yet read is still in
// the macro, so its stored lanes are taken instead.
function automatic void buffer_written(int address, output int unsigned lanes[4]);
  foreach (ecc_pending[i]) begin
    if (ecc_pending[i].target == EccBuffer && ecc_pending[i].address == address) begin
      lanes = ecc_pending[i].stored;
      return;
    end
  end
  buffer_lanes(buffer_peek(address), lanes);
endfunction

function automatic bit ecc_unread(int target, int address);
  case (target)
    EccBuffer: return `GLD_ECC_DATA0.is_unread(11'(address));
    EccLink: return `GLD_ECC_LINK.is_unread(9'(address));
    EccFifo: return `GLD_ECC_FIFO.is_unread(9'(address));
    default: return `GLD_ECC_DESC(0).is_unread(8'(address));
  endcase
endfunction

function automatic bit ecc_is_pending(int target, int address);
  foreach (ecc_pending[i]) if (ecc_pending[i].target == target && ecc_pending[i].address == address) return 1;
  return 0;
endfunction

// A random unread link entry that holds no flip yet and whose next page is
// not zero, or -1. The entry of a chain's last page holds next page 0 and is
// never decoded, and that of a one-page fragment is never read, so neither
// is picked. An unread entry with no flip still holds its written value. The
// model decides from the uplink whether the entry counted.
function automatic int ecc_pick_link();
  int candidates[$];
  for (int address = 0; address < EccWords[EccLink]; address++) begin
    if (!`GLD_ECC_LINK.is_unread(9'(address)) || ecc_is_pending(EccLink, address)) continue;
    if (`GLD_ECC_LINK.peek(9'(address)) % EccWords[EccLink] != 0) candidates.push_back(address);
  end
  if (candidates.size() == 0) return -1;
  return candidates[$urandom_range(candidates.size() - 1)];
endfunction

// A random unread buffer word that holds no flip yet and is surely a full
// word of its fragment, or -1. A fragment owns its pages and stores its
// words in order from the start of its first page, so a word whose next
// word in the page was written after it is not the fragment's last. Partial
// last words are never read and pile up unread on free pages, so a plain
// pick of an unread word nearly always lands on one. The last word of a
// page is never picked, because its successor is on a page we cannot name.
function automatic int ecc_pick_full_buffer();
  int candidates[$];
  for (int address = 0; address < EccWords[EccBuffer]; address++) begin
    if (address % WordsPerPage == WordsPerPage - 1) continue;
    if (!`GLD_ECC_DATA0.is_unread(11'(address)) || ecc_is_pending(EccBuffer, address)) continue;
    if (`GLD_ECC_DATA0.written_after(11'(address + 1), 11'(address))) candidates.push_back(address);
  end
  if (candidates.size() == 0) return -1;
  return candidates[$urandom_range(candidates.size() - 1)];
endfunction

// A random unread word of the target that holds no flip yet, or -1. A
// buffer word is a full word unless any_word is set.
function automatic int ecc_pick(int target, bit any_word = 0);
  int address;
  if (target == EccLink) return ecc_pick_link();
  if (target == EccBuffer && !any_word) return ecc_pick_full_buffer();
  for (int attempt = 0; attempt < 8; attempt++) begin
    case (target)
      EccBuffer: address = `GLD_ECC_DATA0.pick_unread();
      EccFifo: address = `GLD_ECC_FIFO.pick_unread();
      default: address = `GLD_ECC_DESC(0).pick_unread();
    endcase
    if (address < 0) return -1;
    if (!ecc_is_pending(target, address)) return address;
  end
  return -1;
endfunction

// Flips the stored bits and watches the word for its read
function automatic void ecc_apply(inout ecc_flip_t f);
  logic [127:0] data_mask = '0;
  logic [15:0] check_mask = '0;
  logic [143:0] mask = '0;
  f.cycle = cycle;
  for (int k = 0; k < 2; k++) begin
    for (int i = 0; i < f.count[k]; i++) begin
      int position = f.position[k][i];
      if (f.target == EccBuffer && position < BufferDataBits) data_mask[2*position+k] ^= 1'b1;
      else if (f.target == EccBuffer) check_mask[8*k+position-BufferDataBits] ^= 1'b1;
      else mask[position] ^= 1'b1;
    end
  end
  case (f.target)
    EccBuffer: begin
      buffer_lanes(buffer_peek(f.address), f.stored);
      `GLD_ECC_DATA0.flip(11'(f.address), data_mask[63:0]);
      `GLD_ECC_DATA1.flip(11'(f.address), data_mask[127:64]);
      if (check_mask != 0)
        `GLD_ECC_CHECK.flip(10'(f.address >> 1), f.address[0] ? {check_mask, 16'h0} : {16'h0, check_mask});
      `GLD_ECC_DATA0.watch(11'(f.address));
    end
    EccLink: begin
      `GLD_ECC_LINK.flip(9'(f.address), mask[15:0]);
      `GLD_ECC_LINK.watch(9'(f.address));
    end
    EccFifo: begin
      `GLD_ECC_FIFO.flip(9'(f.address), mask[15:0]);
      `GLD_ECC_FIFO.watch(9'(f.address));
    end
    default: begin
      `GLD_ECC_DESC(0).flip(8'(f.address), mask[31:0]);
      `GLD_ECC_DESC(1).flip(8'(f.address), mask[63:32]);
      `GLD_ECC_DESC(2).flip(8'(f.address), mask[95:64]);
      `GLD_ECC_DESC(3).flip(8'(f.address), mask[127:96]);
      `GLD_ECC_DESC_NARROW.flip(8'(f.address), mask[143:128]);
      `GLD_ECC_DESC(0).watch(8'(f.address));
    end
  endcase
  ecc_pending.push_back(f);
  ecc_flips_made[f.target]++;
  if ($test$plusargs("ecc_trace"))
    $display("ecc: cycle %0d flip %s %0d codeword flips %0d and %0d (%p)", cycle, ecc_target_name(f.target), f.address,
             f.count[0], f.count[1], f.position);
endfunction

// Distinct positions for a flip of `count` bits in codeword k
function automatic void ecc_positions(inout ecc_flip_t f, input int k, input int count);
  int bits = f.target == EccBuffer ? 72 : EccCodeBits[f.target];
  f.count[k] = count;
  f.position[k][0] = $urandom_range(bits - 1);
  if (count == 2) begin
    do f.position[k][1] = $urandom_range(bits - 1);
    while (f.position[k][1] == f.position[k][0]);
  end
endfunction

// One flip of `count` bits in codeword 0 (or a random codeword of a buffer
// word), or with `across` one bit in each codeword of a buffer word. With
// no address, a buffer word is a full word unless any_word is set.
function automatic bit ecc_flip_random(int target, int count, bit across, int address = -1, bit any_word = 0);
  ecc_flip_t f;
  if (address < 0) begin
    address = ecc_pick(target, any_word);
    f.full = target == EccBuffer && !any_word;
  end
  if (address < 0) return 0;
  f.target = target;
  f.address = address;
  f.count = '{0, 0};
  if (across) begin
    ecc_positions(f, 0, 1);
    ecc_positions(f, 1, 1);
  end else begin
    ecc_positions(f, EccCodewords[target] == 2 ? $urandom_range(1) : 0, count);
  end
  ecc_apply(f);
  return 1;
endfunction

// A fatal error is recorded when it is decoded, which for a link entry can
// be some edges after its read, so we cannot take the first one read. We
// only know that a decode comes after its read and before the uplink words
// that it changes. An earlier error whose event was out before this read was
// therefore reported first.
function automatic void ecc_fatal(int target, int address, int link_id = -1);
  ecc_fatal_t f;
  int shown = 0;
  int earlier_descriptors = ecc_doubles_read[EccDescriptor] - (target == EccDescriptor);
  for (int u = 0; u < NumUplinks; u++) shown += gm_ecc_flips_shown(u, FollowedDoubleDescriptor);
  foreach (ecc_fatals[i]) begin
    if (ecc_fatals[i].out_by >= 0) continue;
    if (ecc_fatals[i].target == EccLink && gm_ecc_link_outcome(ecc_fatals[i].link_id) >= 0)
      ecc_fatals[i].out_by = ecc_fatals.size();
    if (ecc_fatals[i].target == EccDescriptor && shown == earlier_descriptors) ecc_fatals[i].out_by = ecc_fatals.size();
  end
  f.target = target;
  f.address = address;
  f.link_id = link_id;
  f.out_by = -1;
  ecc_fatals.push_back(f);
endfunction

function automatic bit ecc_fatal_acted(int i);
  return ecc_fatals[i].link_id < 0 || gm_ecc_link_outcome(ecc_fatals[i].link_id) == 1;
endfunction

// Whether fatal error `first`, read before `second`, was surely reported
// before it. The allocator takes returned-page FIFO entries one at a time in
// ring order, so those keep their read order.
function automatic bit ecc_reported_before(int first, int second);
  if (ecc_fatals[first].out_by >= 0 && ecc_fatals[first].out_by <= second) return 1;
  return ecc_fatals[first].target == EccFifo && ecc_fatals[second].target == EccFifo;
endfunction

// Where each flipped buffer word lay, from the model once every event is
// out. A partial last word is never read, so its flip counts nothing. A
// flip in a full word that was written again unread is an error unless the
// test allows it.
function automatic void ecc_settle_buffer(inout longint corrected, inout longint uncorrectable);
  ecc_buffer_fate_t fates[$] = ecc_buffer_fates;
  int full = 0, unshown = 0, partial_read = 0;
  ecc_partial_flips = 0;
  ecc_partial_doubles = 0;
  foreach (ecc_pending[i]) if (ecc_pending[i].target == EccBuffer) fates.push_back('{ecc_pending[i], 0, 0, -1});
  foreach (fates[i]) begin
    ecc_flip_t f = fates[i].flip;
    int unsigned id;
    int uplink, place, singles = 0, doubles = 0;
    place = gm_ecc_buffer_place(f.stored, id, uplink);
    for (int k = 0; k < 2; k++) begin
      singles += f.count[k] == 1;
      doubles += f.count[k] == 2;
    end
    if (f.partial && place != 2)
      tb_error($sformatf("buffer word %0d was flipped as a partial last word on edge %0d, but the model finds it %s",
                         f.address, f.cycle, place == 1 ? "a full word" : "in no event"));
    if (f.full && place == 2)
      tb_error($sformatf("buffer word %0d was flipped on edge %0d as a full word, its next word written after it, but the model finds it the partial last word of a fragment of L1 ID 0x%08h",
                         f.address, f.cycle, id));
    if (place == 2) begin
      ecc_partial_flips++;
      ecc_partial_doubles += doubles > 0;
      partial_read += fates[i].read;
      if (fates[i].read && !f.partial)
        tb_error($sformatf("cycle %0d: buffer word %0d was read, the partial last word of a fragment of L1 ID 0x%08h on uplink %0d, flipped on edge %0d",
                           fates[i].cycle, f.address, id, uplink, f.cycle));
      if (fates[i].counted) begin
        corrected -= singles;
        uncorrectable -= doubles;
      end
    end else begin
      if (place == 1) full++;
      else unshown++;
      if (!fates[i].read && fates[i].cycle >= 0 && !ecc_overwrite_allowed)
        tb_error($sformatf("cycle %0d: flipped buffer word %0d written again before it was read", fates[i].cycle,
                           f.address));
    end
  end
  $display("ecc: flipped buffer words: %0d in partial last words (%0d of them read), %0d in full words, %0d in no event",
           ecc_partial_flips, partial_read, full, unshown);
endfunction

// The expectations of check_ecc from what was read and what the model saw
function automatic void ecc_settle();
  longint corrected = ecc_corrected_base, uncorrectable = ecc_uncorrectable_base;
  int decoded = 0, doubles = 0;
  ecc_settle_buffer(corrected, uncorrectable);
  foreach (ecc_link_ids[i]) begin
    int outcome = gm_ecc_link_outcome(ecc_link_ids[i]);
    if (outcome < 0) tb_error($sformatf("a flipped link entry was read, but no event showed its page (model id %0d)",
                                        ecc_link_ids[i]));
    decoded += outcome == 1;
    doubles += outcome == 1 && ecc_link_double[i];
    if (outcome == 1 && ecc_link_double[i]) uncorrectable++;
    if (outcome == 1 && !ecc_link_double[i]) corrected++;
  end
  $display("ecc: %0d of %0d flipped link entries read were on a page that the chain goes on from", decoded,
           ecc_link_ids.size());
  ecc_links_decoded = decoded;
  ecc_link_doubles_decoded = doubles;
  ecc_corrected_low = corrected;
  ecc_corrected_high = corrected;
  ecc_uncorrectable_low = uncorrectable;
  ecc_uncorrectable_high = uncorrectable;
  ecc_fatal_expected = 0;
  ecc_info_expected = 0;
  ecc_info_allowed.delete();

  // Any fatal error that no other one was surely reported before
  foreach (ecc_fatals[i]) begin
    bit preceded = 0;
    if (!ecc_fatal_acted(i)) continue;
    ecc_fatal_expected = 1;
    for (int j = 0; j < i; j++)
      if (ecc_fatal_acted(j) && ecc_reported_before(j, i)) preceded = 1;
    if (!preceded) ecc_info_allowed.push_back((EccInfoArray[ecc_fatals[i].target] << 16) | ecc_fatals[i].address);
  end
  if (ecc_info_allowed.size() > 0) ecc_info_expected = ecc_info_allowed[0];
endfunction

// ECC_ERROR_INFO may hold any of the allowed values, and check_ecc then
// expects the one it holds
task automatic ecc_accept_info();
  int unsigned info;
  string allowed = "";
  if (!ecc_fatal_expected) return;
  reg_read(RegEccErrorInfo, info);
  foreach (ecc_info_allowed[i]) begin
    allowed = {allowed, $sformatf(" 0x%08h", ecc_info_allowed[i])};
    if (info == ecc_info_allowed[i]) ecc_info_expected = info;
  end
  $display("ecc: ECC_ERROR_INFO 0x%08h, allowed of %0d fatal errors:%s", info, ecc_fatals.size(), allowed);
endtask

// A counter clear with the block quiet: nothing read so far counts
function automatic void ecc_cleared();
  ecc_corrected_base = 0;
  ecc_uncorrectable_base = 0;
  ecc_link_ids.delete();
  ecc_link_double.delete();
  ecc_fatals.delete();
  foreach (ecc_buffer_fates[i]) ecc_buffer_fates[i].counted = 0;
endfunction

// A watched word was read: what the block must now show
function automatic void ecc_read(ecc_flip_t f);
  int doubles = 0;
  logic [127:0] double_mask = '0;
  int unsigned lanes[4];
  if (f.target == EccLink) begin
    buffer_written(WordsPerPage * f.address, lanes);
    ecc_link_ids.push_back(gm_ecc_link_read(lanes, f.count[0] == 2, cycle));
    ecc_link_double.push_back(f.count[0] == 2);
    ecc_flips_read[f.target]++;
    if (f.count[0] == 2) begin
      ecc_doubles_read[f.target]++;
      ecc_fatal(f.target, f.address, ecc_link_ids[$]);
      $display("ecc: cycle %0d double error read in link entry %0d, flipped on edge %0d", cycle, f.address, f.cycle);
    end
    return;
  end
  if (f.partial) begin
    tb_error($sformatf("cycle %0d: buffer word %0d was read, the partial last word of its fragment, flipped on edge %0d",
                       cycle, f.address, f.cycle));
    return;
  end
  for (int k = 0; k < 2; k++) begin
    if (f.count[k] == 1) ecc_corrected_base++;
    if (f.count[k] == 2) begin
      doubles++;
      for (int i = 0; i < 2; i++)
        if (f.target == EccBuffer && f.position[k][i] < BufferDataBits) double_mask[2*f.position[k][i]+k] ^= 1'b1;
    end
  end
  ecc_flips_read[f.target]++;
  if (doubles == 0 && ecc_follow_singles) begin
    if (f.target == EccBuffer) gm_ecc_buffer_single(f.stored, cycle);
    if (f.target == EccDescriptor) gm_ecc_descriptor_single(f.address / NumChips, f.address % NumChips, cycle);
  end
  if (doubles == 0) return;
  ecc_doubles_read[f.target]++;
  ecc_uncorrectable_base += doubles;
  case (f.target)
    EccBuffer: begin
      buffer_lanes(double_mask, lanes);
      gm_ecc_buffer_double(f.stored, lanes, cycle);
    end
    EccFifo: ;
    default: gm_ecc_descriptor_double(f.address / NumChips, f.address % NumChips, cycle);
  endcase
  if (EccInfoArray[f.target] >= 0) ecc_fatal(f.target, f.address);
  $display("ecc: cycle %0d double error read in %s %0d, flipped on edge %0d", cycle, ecc_target_name(f.target),
           f.address, f.cycle);
endfunction

function automatic void ecc_take(int target, int address, bit was_read);
  foreach (ecc_pending[i]) begin
    if (ecc_pending[i].target != target || ecc_pending[i].address != address) continue;
    if (target == EccBuffer)
      ecc_buffer_fates.push_back('{ecc_pending[i], was_read, was_read && !ecc_pending[i].partial, cycle});
    if (was_read) begin
      ecc_read(ecc_pending[i]);
    end else begin
      ecc_overwritten++;
      // A buffer word is sorted by ecc_settle, since a partial last word is
      // never read and is written again with its page
      if (!ecc_overwrite_allowed && target != EccBuffer)
        tb_error($sformatf("cycle %0d: flipped %s %0d written again before it was read", cycle,
                           ecc_target_name(target), address));
    end
    ecc_pending.delete(i);
    return;
  end
endfunction

// Called in every sample phase, after the edge's accesses
function automatic void ecc_poll();
  int address;
  while (`GLD_ECC_DATA0.take_read(address)) ecc_take(EccBuffer, address, 1);
  while (`GLD_ECC_DATA0.take_write(address)) ecc_take(EccBuffer, address, 0);
  while (`GLD_ECC_LINK.take_read(address)) ecc_take(EccLink, address, 1);
  while (`GLD_ECC_LINK.take_write(address)) ecc_take(EccLink, address, 0);
  while (`GLD_ECC_FIFO.take_read(address)) ecc_take(EccFifo, address, 1);
  while (`GLD_ECC_FIFO.take_write(address)) ecc_take(EccFifo, address, 0);
  while (`GLD_ECC_DESC(0).take_read(address)) ecc_take(EccDescriptor, address, 1);
  while (`GLD_ECC_DESC(0).take_write(address)) ecc_take(EccDescriptor, address, 0);
endfunction

// Flips land between the sample phase and the next edge
task automatic ecc_wait_flip_point();
  @(negedge clk);
  #5.5;
endtask

function automatic void ecc_report();
  for (int t = 0; t < EccTargets; t++)
    $display("ecc: %s: %0d flips, %0d read, %0d of them double", ecc_target_name(t), ecc_flips_made[t],
             ecc_flips_read[t], ecc_doubles_read[t]);
  $display("ecc: %0d flips still unread, which count nothing, and %0d overwritten before their read", ecc_pending.size(),
           ecc_overwritten);
endfunction

// Random flips about every `every` cycles over the targets in `targets`
// (a bit mask), single bits only, `across_percent` of the buffer flips with
// one bit in each codeword. Most buffer flips take a full word, and
// ecc_any_word_percent of them any unread word, which is then nearly always
// a partial last word that must count nothing.
bit ecc_random_on;
int ecc_any_word_percent = 10;

function automatic bit ecc_any_word();
  return $urandom_range(99) < ecc_any_word_percent;
endfunction

task automatic ecc_random_loop(int every, int targets, int across_percent);
  forever begin
    int target;
    repeat (uniform(every / 2, every + every / 2)) @(posedge clk);
    if (!ecc_random_on) continue;
    ecc_wait_flip_point();
    if (!ports_working()) continue;
    for (int attempt = 0; attempt < 8; attempt++) begin
      target = $urandom_range(EccTargets - 1);
      if (!targets[target]) continue;
      if (ecc_flip_random(target, 1, target == EccBuffer && $urandom_range(99) < across_percent, -1, ecc_any_word()))
        break;
    end
  end
endtask

// Waits for an unread word of the target and flips it, or fails after
// `limit` cycles
task automatic ecc_flip_when(int target, int count, bit across, int limit = 20000);
  longint start = cycle;
  forever begin
    ecc_wait_flip_point();
    if (ecc_flip_random(target, count, across)) return;
    if (cycle - start > limit) begin
      tb_error($sformatf("no unread %s to flip within %0d cycles", ecc_target_name(target), limit));
      return;
    end
  end
endtask

// A double flip in the first unread FIFO entry after the last one read,
// which the allocator takes next, since the FIFO is a ring. Pages that were
// never used come from a count and not from the FIFO, so the FIFO has
// entries only once pages have come back.
function automatic int ecc_fifo_ahead();
  if (`GLD_ECC_FIFO.last_read_address() < 0) return -1;
  for (int i = 1; i < EccWords[EccFifo]; i++) begin
    int address = (`GLD_ECC_FIFO.last_read_address() + i) % EccWords[EccFifo];
    if (ecc_unread(EccFifo, address) && !ecc_is_pending(EccFifo, address)) return address;
  end
  return -1;
endfunction

task automatic ecc_fifo_double_ahead(int limit = 40000);
  longint start = cycle;
  forever begin
    ecc_wait_flip_point();
    if (ecc_fifo_ahead() >= 0) begin
      void'(ecc_flip_random(EccFifo, 2, 0, ecc_fifo_ahead()));
      return;
    end
    if (cycle - start > limit) begin
      tb_error($sformatf("no unread FIFO entry ahead of the allocator within %0d cycles", limit));
      return;
    end
  end
endtask

// A double flip in the first word of `words` (addresses in write order) that
// is still unread
task automatic ecc_double_first_unread(int target, int words[$], bit across = 0);
  ecc_wait_flip_point();
  foreach (words[i]) begin
    if (ecc_unread(target, words[i]) && !ecc_is_pending(target, words[i])) begin
      void'(ecc_flip_random(target, 2, across, words[i]));
      return;
    end
  end
  tb_error($sformatf("none of %0d logged %s addresses is unread", words.size(), ecc_target_name(target)));
endtask

// PAGES_LOST in traffic. Pages are lost only by a double error acted on in a
// descriptor, a link entry or a returned-page FIFO entry, so the count must
// read zero until such a word has been read since the block was last idle
// with every page free. Where only FIFO entries have failed since then, each
// lost at most one page.
int ecc_lost_at_idle[EccTargets];
int ecc_lost_reads_zero;
int ecc_lost_reads_bounded;
int ecc_lost_reads_open;
int unsigned ecc_lost_largest;
bit ecc_lost_watched;

function automatic int ecc_lost_since_idle(int target);
  return ecc_doubles_read[target] - ecc_lost_at_idle[target];
endfunction

task automatic ecc_lost_read();
  int unsigned lost;
  int fifo, others;
  ecc_lost_watched = 1;
  reg_read(RegPagesLost, lost);
  if (lost > ecc_lost_largest) ecc_lost_largest = lost;
  fifo = ecc_lost_since_idle(EccFifo);
  others = ecc_lost_since_idle(EccLink) + ecc_lost_since_idle(EccDescriptor);
  if (others > 0) begin
    ecc_lost_reads_open++;
  end else if (fifo > 0) begin
    ecc_lost_reads_bounded++;
    if (lost > fifo)
      tb_error($sformatf("cycle %0d: PAGES_LOST %0d in traffic with %0d FIFO entries lost since the block was idle",
                         cycle, lost, fifo));
  end else begin
    ecc_lost_reads_zero++;
    if (lost != 0)
      tb_error($sformatf("cycle %0d: PAGES_LOST %0d in traffic with no page-losing error since the block was idle",
                         cycle, lost));
  end
endtask

// Every page free: whatever failed before can lose no page after this
task automatic ecc_lost_idle();
  int unsigned occupancy, lost;
  int read_so_far[EccTargets] = ecc_doubles_read;
  reg_read(RegOccupancy, occupancy);
  reg_read(RegPagesLost, lost);
  if (occupancy[25:16] == 0 && lost == 0 && ecc_doubles_read == read_so_far) ecc_lost_at_idle = read_so_far;
endtask

task automatic ecc_drain();
  drain();
  ecc_lost_idle();
endtask

// The rest of the triggers, with PAGES_LOST read about every `period` cycles
task automatic ecc_traffic(int period = 200);
  longint next = cycle + period;
  while (trig.remaining > 0) begin
    wait_cycles(10);
    if (cycle >= next) begin
      ecc_lost_read();
      next = cycle + period;
    end
  end
endtask

task automatic ecc_run_triggers(int count);
  trig.start(count);
  ecc_traffic();
endtask

task automatic ecc_wait_reading(int cycles, int period = 200);
  longint ends = cycle + cycles;
  while (cycle + period < ends) begin
    wait_cycles(period);
    ecc_lost_read();
  end
  while (cycle < ends) wait_cycles(1);
endtask

task automatic ecc_end();
  drain();
  ecc_report();
  ecc_settle();
  ecc_accept_info();
  check_counters();
  if (ecc_lost_watched) begin
    $display("ecc: PAGES_LOST read %0d times in traffic, %0d where it must be zero, %0d bounded by the FIFO entries lost, %0d with a chain or descriptor lost, largest value %0d",
             ecc_lost_reads_zero + ecc_lost_reads_bounded + ecc_lost_reads_open, ecc_lost_reads_zero,
             ecc_lost_reads_bounded, ecc_lost_reads_open, ecc_lost_largest);
    if (ecc_lost_reads_zero == 0) tb_error("no read of PAGES_LOST in traffic came where it must be zero");
  end
endtask

// Hold the uplink once `count` more events have gone out
task automatic ecc_send_events(int count, int limit = 40000);
  longint target = board.events_seen + count;
  longint start = cycle;
  serializer.hold = 0;
  while (board.events_seen < target && cycle - start < limit) @(posedge clk);
  serializer.hold = 1;
  if (board.events_seen < target) tb_error($sformatf("only %0d of %0d events left", board.events_seen - target + count,
                                                     count));
endtask

task automatic expect_register(int address, int unsigned mask, int unsigned expected, string name);
  int unsigned value;
  reg_read(address, value);
  if ((value & mask) != expected)
    tb_error($sformatf("cycle %0d: %s is 0x%08h, expected 0x%08h", cycle, name, value & mask, expected));
endtask

task automatic set_quota(int unsigned guarantee);
  reg_write(RegQuota, 32'h0003_0000 | guarantee);
  reg_write(RegBusyPages, 32'h01F0_01FF);
  reg_write(RegCredit, 32'hFFFF_0FFF);
  commit();
endtask

// Records of a fixed size on one chip, nothing on the others
task automatic only_chip(int chip, int regions, int hits);
  for (int c = 0; c < NumChips; c++) begin
    chips[c].fixed_regions = c == chip ? regions : 0;
    chips[c].fixed_hits = hits;
    chips[c].padding_percent = 0;
  end
endtask

task automatic all_chips_nominal();
  for (int c = 0; c < NumChips; c++) begin
    chips[c].fixed_regions = -1;
    chips[c].fixed_hits = 0;
    chips[c].padding_percent = 10;
  end
endtask

// The table against the RTL's own writes: each buffer word written comes
// with a write of its half row of check bits, on the same edge
task automatic ecc_layout_check();
  int checked = 0;
  `GLD_ECC_DATA0.set_write_log(1);
  `GLD_ECC_CHECK.set_write_log(1);
  wait_cycles(3000);
  foreach (`GLD_ECC_DATA0.write_log[i]) begin
    int address = `GLD_ECC_DATA0.write_log[i];
    if (i >= `GLD_ECC_CHECK.write_log.size()) break;
    checked++;
    if (`GLD_ECC_CHECK.write_log[i] != address >> 1 ||
        `GLD_ECC_CHECK.write_mask_log[i] != (address[0] ? 32'hFFFF_0000 : 32'h0000_FFFF))
      tb_error($sformatf("layout: buffer word %0d written with check row %0d mask 0x%08h", address,
                         `GLD_ECC_CHECK.write_log[i], `GLD_ECC_CHECK.write_mask_log[i]));
  end
  if (checked == 0 || `GLD_ECC_DATA0.write_log.size() != `GLD_ECC_CHECK.write_log.size())
    tb_error($sformatf("layout: %0d buffer words and %0d check rows written", `GLD_ECC_DATA0.write_log.size(),
                       `GLD_ECC_CHECK.write_log.size()));
  `GLD_ECC_DATA0.set_write_log(0);
  `GLD_ECC_CHECK.set_write_log(0);
  $display("layout: %0d buffer words written with their check half rows", checked);
endtask

// Random traffic with single flips in every array
task automatic test_ecc_random();
  int every = 200, across = 10, triggers = 1000;
  void'($value$plusargs("ecc_every=%d", every));
  void'($value$plusargs("ecc_across=%d", across));
  void'($value$plusargs("triggers=%d", triggers));
  bring_up();
  serializer.mode = ReadyRandom;
  serializer.ready_percent = 60;
  // Longer fragments on one chip, so that some chains go on past a page
  chips[3].mean_regions = 10.0;
  trig.start(triggers);
  ecc_layout_check();
  ecc_random_on = 1;
  fork
    ecc_random_loop(every, 4'b1111, across);
  join_none
  ecc_traffic();
  ecc_random_on = 0;
  ecc_end();
  for (int t = 0; t < EccTargets; t++)
    if (ecc_flips_read[t] == 0) tb_error($sformatf("no flip of a %s was read", ecc_target_name(t)));
  if (ecc_links_decoded == 0) tb_error("no flipped link entry was decoded");
endtask

// Records and hits per record of the injection test's fragments whose only
// buffer word is a partial last word: 1, 2, 3 and 2 payload words
localparam int InjectPartialRegions[4] = '{1, 1, 2, 2};
localparam int InjectPartialHits[4] = '{1, 4, 4, 1};

// Follows the check-bit flip that ECC_INJECT value `inject` asks for in
// buffer word `address` as a flip of no data bit
function automatic void inject_follow(int address, int unsigned inject);
  ecc_flip_t f;
  int codeword = inject[8];
  f.target = EccBuffer;
  f.address = address;
  f.count = '{0, 0};
  f.count[codeword] = inject[9] ? 2 : 1;
  f.position[codeword][0] = BufferDataBits + inject[2:0];
  f.position[codeword][1] = BufferDataBits + ((inject[2:0] + 1) % 8);
  f.cycle = cycle;
  buffer_lanes(buffer_peek(address), f.stored);
  `GLD_ECC_DATA0.watch(11'(address));
  ecc_pending.push_back(f);
endfunction

// Until event `id` has left uplink 0, and 30 cycles more
task automatic inject_event_out(int unsigned id, string where, int limit = 5000);
  longint start = cycle;
  while (!board.event_done_cycle.exists(id) && cycle - start < limit) @(posedge clk);
  if (!board.event_done_cycle.exists(id))
    tb_error($sformatf("%s: event 0x%08h not out within %0d cycles", where, id, limit));
  wait_cycles(30);
endtask

// ECC_INJECT in each mode, on a fragment of one chip with the others empty.
// Cases 0 to 3 and 8 to 11 take the first of two full buffer words. Cases 4
// to 7 first send a fragment of one to three payload words, whose one buffer
// word is a partial last word and takes no flip, so the request is still
// armed once that event is out. The flip then lands on the first of two full
// words of the next fragment. Cases 8 to 11 flip the named check bits back
// in the stored word as soon as it is written, which leaves a clean word
// only where the block flipped exactly those bits.
task automatic test_ecc_inject();
  int injected = 0;
  bring_up();
  trig.mean_gap = 400.0;
  foreach (chips[c]) chips[c].latency_min = 20;
  foreach (chips[c]) chips[c].latency_max = 40;
  for (int mode = 0; mode < 12; mode++) begin
    int chip = mode % NumChips;
    int unsigned inject = (1 << 16) | ((mode >> 1) & 1) << 9 | (mode & 1) << 8 | $urandom_range(7);
    int unsigned id;
    int address;
    int codeword = inject[8];
    bit is_double = inject[9];
    bit undo = mode >= 8;
    bit partial = mode >= 4 && mode < 8;
    string name = $sformatf("case %0d", mode);
    logic [15:0] check_mask = '0;
    if (partial) only_chip(chip, InjectPartialRegions[mode-4], InjectPartialHits[mode-4]);
    else only_chip(chip, 6, 4);
    wait_cycles(200);
    `GLD_ECC_DATA0.set_write_log(1);
    reg_write(RegEccInject, inject);
    expect_register(RegEccInject, 32'hFFFF_FFFF, inject, "ECC_INJECT before a word is stored");
    if (`GLD_ECC_DATA0.write_log.size() != 0) tb_error("a buffer word was stored before the injection test's trigger");

    // Partial last word
    if (partial) begin
      id = trig.next_id;
      run_triggers(1);
      inject_event_out(id, name);
      if (`GLD_ECC_DATA0.write_log.size() != 1)
        tb_error($sformatf("%s: %0d buffer words stored for a fragment of fewer than four payload words", name,
                           `GLD_ECC_DATA0.write_log.size()));
      expect_register(RegEccInject, 32'hFFFF_FFFF, inject, {name, ": ECC_INJECT after a partial last word"});
      only_chip(chip, 6, 4);
      `GLD_ECC_DATA0.set_write_log(1);
    end

    // First full word
    id = trig.next_id;
    run_triggers(1);
    while (`GLD_ECC_DATA0.write_log.size() == 0) @(posedge clk);
    ecc_wait_flip_point();
    address = `GLD_ECC_DATA0.write_log[0];
    `GLD_ECC_DATA0.set_write_log(0);
    check_mask[8*codeword+inject[2:0]] = 1'b1;
    if (is_double) check_mask[8*codeword+(inject[2:0]+1)%8] = 1'b1;
    if (undo) begin
      `GLD_ECC_CHECK.flip(10'(address >> 1), address[0] ? {check_mask, 16'h0} : {16'h0, check_mask});
    end else begin
      inject_follow(address, inject);
      injected++;
    end
    expect_register(RegEccInject, 32'hFFFF_FFFF, inject & ~(1 << 16), {name, ": ECC_INJECT after the flip"});
    gm_ecc_self_cleared(0, 1);
    $display("ecc_inject: 0x%08h applied to buffer word %0d of chip %0d%s", inject, address, chip,
             undo ? ", flipped back" : partial ? ", after a partial last word" : "");
    inject_event_out(id, name);
    expect_register(RegEccCorrected, 32'hFFFF_FFFF, 32'(ecc_corrected_base), {name, ": ECC_CORRECTED once out"});
    expect_register(RegEccUncorrectable, 32'hFFFF_FFFF, 32'(ecc_uncorrectable_base),
                    {name, ": ECC_UNCORRECTABLE once out"});
    ecc_wait_reading(600);
  end
  // A write with ARMED clear cancels the request
  reg_write(RegEccInject, 32'h0001_0003);
  reg_write(RegEccInject, 32'h0000_0003);
  expect_register(RegEccInject, 32'hFFFF_FFFF, 32'h0000_0003, "ECC_INJECT after a cancel");
  all_chips_nominal();
  ecc_run_triggers(20);
  ecc_end();
  if (ecc_flips_read[EccBuffer] != injected)
    tb_error($sformatf("%0d of %0d injected full words were read", ecc_flips_read[EccBuffer], injected));
  if (ecc_partial_flips != 0)
    tb_error($sformatf("%0d injected flips lay in partial last words", ecc_partial_flips));
endtask

// Short fragments of the partial-word injection test: chip, records and
// hits per record (1, 2, 3, 2 and 3 payload words), and the ECC_INJECT
// value. Case 3 is a double flip of check bits 7 and 0 of codeword 0. In
// case 4 the testbench flips the named check bits back in the long
// fragment's first word as soon as it is stored, so its event is clean and
// counts nothing only where the block flipped exactly that word.
localparam int ShortCases = 5;
localparam int ShortChip[ShortCases] = '{3, 1, 2, 0, 1};
localparam int ShortRegions[ShortCases] = '{1, 1, 2, 2, 2};
localparam int ShortHits[ShortCases] = '{1, 4, 4, 1, 4};
localparam int unsigned ShortInject[ShortCases] = '{32'h0001_0107, 32'h0001_0001, 32'h0001_0105, 32'h0001_0207,
                                                   32'h0001_0306};
localparam bit ShortUndo[ShortCases] = '{0, 0, 0, 0, 1};
// 12 records of two hits fill 12 payload words, three full buffer words
localparam int LongRegions = 12;
localparam int LongHits = 2;

task automatic inject_expect(string where, int unsigned id, int unsigned inject, longint corrected,
                             longint uncorrectable, int chip, int corrupted, bit [3:0] trailer_bits);
  expect_register(RegEccInject, 32'hFFFF_FFFF, inject, {where, ": ECC_INJECT"});
  expect_register(RegEccCorrected, 32'hFFFF_FFFF, 32'(corrected), {where, ": ECC_CORRECTED"});
  expect_register(RegEccUncorrectable, 32'hFFFF_FFFF, 32'(uncorrectable), {where, ": ECC_UNCORRECTABLE"});
  expect_counter_value(chip, CntFragmentsCorrupted, corrupted, {where, ": FRAGMENTS_CORRUPTED"});
  if (!board.event_corrupted.exists(id))
    tb_error($sformatf("%s: no trailer of event 0x%08h was seen", where, id));
  else if (board.event_corrupted[id] != trailer_bits)
    tb_error($sformatf("%s: event 0x%08h trailer bits 19:16 are %b, expected %b", where, id,
                       board.event_corrupted[id], trailer_bits));
endtask

// ECC_INJECT armed with the chips quiet, then a fragment whose one buffer
// word is a partial last word, then one of 12 payload words. The request
// stays armed past the short fragment, which counts nothing, and the flip
// lands on the first word of the long one and counts once its event is out.
task automatic test_ecc_inject_partial();
  longint corrected = 0, uncorrectable = 0;
  int corrupted[NumChips] = '{default: 0};
  int followed = 0, doubles = 0;
  bring_up();
  reg_write(RegHealth, 32'h000F_0001);
  commit();
  for (int k = 0; k < ShortCases; k++) begin
    int chip = ShortChip[k];
    int unsigned inject = ShortInject[k];
    bit is_double = inject[9];
    bit undo = ShortUndo[k];
    int unsigned id;
    int address;
    longint start;
    logic [15:0] check_mask = '0;
    string name = $sformatf("case %0d, chip %0d, 0x%08h", k, chip, inject);

    // Armed with the chips quiet
    only_chip(chip, ShortRegions[k], ShortHits[k]);
    while (!chips_idle()) wait_cycles(10);
    wait_cycles(50);
    `GLD_ECC_DATA0.set_write_log(1);
    reg_write(RegEccInject, inject);
    id = trig.next_id;
    trig.directed.push_back(cycle + 12);

    // Short fragment
    inject_event_out(id, name);
    if (`GLD_ECC_DATA0.write_log.size() != 1)
      tb_error($sformatf("%s: %0d buffer words stored for %0d records of %0d hits", name,
                         `GLD_ECC_DATA0.write_log.size(), ShortRegions[k], ShortHits[k]));
    inject_expect({name, ", after the short fragment"}, id, inject, corrected, uncorrectable, chip, corrupted[chip],
                  4'b0000);

    // Long fragment
    only_chip(chip, LongRegions, LongHits);
    `GLD_ECC_DATA0.set_write_log(1);
    id = trig.next_id;
    trig.directed.push_back(cycle + 12);
    start = cycle;
    while (`GLD_ECC_DATA0.write_log.size() == 0 && cycle - start < 2000) @(posedge clk);
    ecc_wait_flip_point();
    if (`GLD_ECC_DATA0.write_log.size() == 0) begin
      tb_error($sformatf("%s: no buffer word stored for the long fragment", name));
      continue;
    end
    address = `GLD_ECC_DATA0.write_log[0];
    check_mask[8*inject[8]+inject[2:0]] = 1'b1;
    if (is_double) check_mask[8*inject[8]+(inject[2:0]+1)%8] = 1'b1;
    if (undo) begin
      `GLD_ECC_CHECK.flip(10'(address >> 1), address[0] ? {check_mask, 16'h0} : {16'h0, check_mask});
    end else begin
      inject_follow(address, inject);
      followed++;
      doubles += is_double;
    end
    inject_event_out(id, name);
    if (`GLD_ECC_DATA0.write_log.size() != 3)
      tb_error($sformatf("%s: %0d buffer words stored for 12 payload words", name, `GLD_ECC_DATA0.write_log.size()));
    `GLD_ECC_DATA0.set_write_log(0);
    corrected += !undo && !is_double;
    uncorrectable += !undo && is_double;
    corrupted[chip] += !undo && is_double;
    gm_ecc_self_cleared(0, 1);
    inject_expect({name, ", after the long fragment"}, id, inject & ~(1 << 16), corrected, uncorrectable, chip,
                  corrupted[chip], !undo && is_double ? 4'(1 << chip) : 4'b0000);
    $display("ecc_inject_partial: %s, buffer word %0d of the long fragment %s", name, address,
             undo ? "flipped back" : "followed");
  end
  ecc_end();
  if (ecc_flips_read[EccBuffer] != followed)
    tb_error($sformatf("%0d of %0d followed words were read", ecc_flips_read[EccBuffer], followed));
  if (ecc_doubles_read[EccBuffer] != doubles)
    tb_error($sformatf("%0d of %0d double flips were read", ecc_doubles_read[EccBuffer], doubles));
  if (ecc_partial_flips != 0)
    tb_error($sformatf("%0d followed words lay in partial last words", ecc_partial_flips));
endtask

// Fragments of the partial word test, records and hits per record: 1, 2,
// 3, 5, 7, 11, 14 and 18 payload words. The last one's second page holds
// only its partial last word.
localparam int PartialCases = 8;
localparam int PartialRegions[PartialCases] = '{1, 1, 2, 4, 5, 9, 11, 14};
localparam int PartialHits[PartialCases] = '{1, 4, 4, 4, 4, 4, 4, 4};

// Flips in the partial last words of fragments, which are never read and
// count nothing, next to flips in full words of the same fragments, which
// count as usual. The uplink is held behind a long event while the
// fragments are stored and flipped, so that the reader cannot reach them.
task automatic test_ecc_partial_words();
  int rounds = 2, full_flips = 0, full_doubles = 0, partial_flips = 0;
  void'($value$plusargs("partial_rounds=%d", rounds));
  bring_up();
  for (int round = 0; round < rounds; round++) begin
    int logged[PartialCases][$];
    serializer.hold = 1;
    only_chip(round % NumChips, 140, 8);
    run_triggers(1);
    for (int c = 0; c < PartialCases; c++) begin
      only_chip((round + c) % NumChips, PartialRegions[c], PartialHits[c]);
      while (!chips_idle()) wait_cycles(10);
      wait_cycles(50);
      `GLD_ECC_DATA0.set_write_log(1);
      run_triggers(1);
      while (!chips_idle()) wait_cycles(10);
      wait_cycles(50);
      logged[c] = `GLD_ECC_DATA0.write_log;
      `GLD_ECC_DATA0.set_write_log(0);
    end

    ecc_wait_flip_point();
    for (int c = 0; c < PartialCases; c++) begin
      int words = (PartialRegions[c] * (23 + 4 * PartialHits[c]) + 31) / 32;
      int full_words = words / 4;
      int kind = (round * PartialCases + c) % 3;
      if (logged[c].size() != (words + 3) / 4) begin
        tb_error($sformatf("case %0d: %0d buffer words stored for %0d payload words", c, logged[c].size(), words));
        continue;
      end
      foreach (logged[c][i]) begin
        if (!ecc_unread(EccBuffer, logged[c][i]))
          tb_error($sformatf("case %0d: buffer word %0d of %0d was read with the uplink held", c, i,
                             logged[c].size()));
      end
      if (words % 4 != 0 && ecc_unread(EccBuffer, logged[c][$])) begin
        void'(ecc_flip_random(EccBuffer, kind == 1 ? 2 : 1, kind == 2, logged[c][$]));
        ecc_pending[$].partial = 1;
        partial_flips++;
      end
      if (full_words > 0) begin
        int address = logged[c][$urandom_range(full_words - 1)];
        bit is_double = (round + c) % 2;
        if (ecc_unread(EccBuffer, address)) begin
          void'(ecc_flip_random(EccBuffer, is_double ? 2 : 1, 0, address));
          full_flips++;
          full_doubles += is_double;
        end
      end
    end
    $display("ecc_partial_words: round %0d, %0d flips in partial last words and %0d in full words so far", round,
             partial_flips, full_flips);
    serializer.hold = 0;
    drain();
  end
  all_chips_nominal();
  ecc_run_triggers(40);
  ecc_end();
  if (ecc_flips_read[EccBuffer] != full_flips)
    tb_error($sformatf("%0d of %0d flipped full words were read", ecc_flips_read[EccBuffer], full_flips));
  if (ecc_doubles_read[EccBuffer] != full_doubles)
    tb_error($sformatf("%0d of %0d double errors in full words were read", ecc_doubles_read[EccBuffer], full_doubles));
  if (ecc_partial_flips != partial_flips)
    tb_error($sformatf("%0d flips lay in partial last words, %0d were planted there", ecc_partial_flips,
                       partial_flips));
endtask

// Double flips in buffer words: within a codeword (data, check, or one of
// each) and across the two codewords, which counts two corrections
task automatic test_ecc_double_buffer();
  bring_up();
  serializer.mode = ReadyRandom;
  serializer.ready_percent = 60;
  trig.start(400);
  for (int k = 0; k < 12; k++) begin
    ecc_wait_reading(uniform(1000, 2000));
    ecc_flip_when(EccBuffer, 2, k % 3 == 2);
  end
  ecc_traffic();
  ecc_end();
  // Every flip took a full word, so each must be read
  if (ecc_doubles_read[EccBuffer] != 8)
    tb_error($sformatf("%0d of 8 double errors in full words were read", ecc_doubles_read[EccBuffer]));
  if (ecc_flips_read[EccBuffer] != 12)
    tb_error($sformatf("%0d of 12 flipped full words were read", ecc_flips_read[EccBuffer]));
endtask

// Double flips in link entries. The uplink is held while five chains of
// four pages wait in the buffer (49 words each, so the fourth page holds
// only the partial last word). The reader walks ahead of the held uplink,
// so the flip takes an entry of the first four chains that is still unread
// and not a chain's last, whose entry is never decoded. Case k prefers page
// k mod 3 of its chain. A break behind page 2 leaves only the partial last
// word, which comes from the descriptor, so that event loses no payload and
// its trailer bit stays clear, while a break behind page 0 or 1 zeroes full
// words and sets it. PAGES_LOST is read while a later chain still holds
// pages, before the rebuild: the pages after the flipped one are lost.
task automatic test_ecc_double_link();
  int unsigned lost, uncorrectable;
  bring_up();
  ecc_overwrite_allowed = 1;
  set_quota(48);
  for (int k = 0; k < 4; k++) begin
    int logged[$], candidates[$], preferred[$];
    int chip = k % NumChips;
    int sent = 0, index = -1;
    longint corrupted = board.corrupted_trailers;
    longint first_event = board.events_seen;
    longint broken_event;
    serializer.hold = 1;
    only_chip(chip, 40, 4);
    `GLD_ECC_LINK.set_write_log(1);
    run_triggers(5);
    while (!chips_idle()) wait_cycles(10);
    wait_cycles(100);
    logged = `GLD_ECC_LINK.write_log;
    `GLD_ECC_LINK.set_write_log(0);
    if (logged.size() != 20) tb_error($sformatf("case %0d: %0d link entries written for five chains of four pages", k,
                                                logged.size()));
    foreach (logged[i]) begin
      if (i < 16 && i % 4 != 3 && ecc_unread(EccLink, logged[i])) candidates.push_back(i);
    end
    $display("ecc_double_link: case %0d, unread entries that a walk decodes at log places %p", k, candidates);
    foreach (candidates[i]) if (candidates[i] % 4 == k % 3) preferred.push_back(candidates[i]);
    if (preferred.size() > 0) index = preferred[$urandom_range(preferred.size() - 1)];
    else if (candidates.size() > 0) index = candidates[$urandom_range(candidates.size() - 1)];
    candidates.delete();
    broken_event = first_event + index / 4;
    if (index < 0) begin
      tb_error($sformatf("case %0d: every link entry of the first four chains was read with the uplink held", k));
    end else begin
      candidates.push_back(logged[index]);
      ecc_double_first_unread(EccLink, candidates);
      // The walker reads link entries ahead and acts on one when it gets
      // there, so the uplink trickles until ECC_UNCORRECTABLE counts the
      // entry. The pages behind it must be lost by then, with the uplink held
      // and the broken chain's event not yet out.
      begin
        longint start = cycle;
        serializer.mode = ReadyRandom;
        serializer.ready_percent = 10;
        serializer.hold = 0;
        do reg_read(RegEccUncorrectable, uncorrectable);
        while (uncorrectable != k + 1 && cycle - start < 20000);
        serializer.hold = 1;
        serializer.mode = ReadyAlways;
        wait_cycles(20);
        reg_read(RegPagesLost, lost);
        $display("ecc_double_link: case %0d chip %0d, page %0d of chain %0d, PAGES_LOST %0d once counted, %s", k, chip,
                 index % 4, index / 4, lost, board.events_seen > broken_event ? "its event out" : "its event not yet out");
        if (ecc_doubles_read[EccLink] != k + 1) tb_error($sformatf("case %0d: the flipped link entry was not read", k));
        else if (uncorrectable != k + 1) tb_error($sformatf("case %0d: the double error was never counted", k));
        else if (lost != 3 - index % 4)
          tb_error($sformatf("case %0d: PAGES_LOST %0d once a double error on page %0d of a 4-page chain was counted, expected %0d",
                             k, lost, index % 4, 3 - index % 4));
      end
      // Once the event with the broken chain has gone out
      while (board.events_seen <= broken_event && sent < 5) begin
        ecc_send_events(1);
        sent++;
      end
      wait_cycles(50);
      reg_read(RegPagesLost, lost);
      $display("ecc_double_link: case %0d, PAGES_LOST %0d once its event has gone out, %0d corrupted trailers", k, lost,
               board.corrupted_trailers - corrupted);
      if (lost != 3 - index % 4)
        tb_error($sformatf("case %0d: PAGES_LOST %0d once the broken chain's event was out, expected %0d", k, lost,
                           3 - index % 4));
      if (board.corrupted_trailers - corrupted != (index % 4 < 2))
        tb_error($sformatf("case %0d: %0d trailers with a corrupted bit once the chain broken behind page %0d of 4 was out, expected %0d",
                           k, board.corrupted_trailers - corrupted, index % 4, index % 4 < 2));
    end
    serializer.hold = 0;
    drain();
    expect_register(RegPagesLost, 32'h3FF, 0, "PAGES_LOST at idle");
    expect_register(RegOccupancy, 32'h03FF_0000, 0, "OCCUPANCY used pages at idle");
    ecc_lost_idle();
  end
  all_chips_nominal();
  ecc_run_triggers(100);
  ecc_end();
endtask

// Double flips in returned-page FIFO entries in traffic: each loses its page
// until the buffer is idle again
task automatic test_ecc_double_fifo();
  bring_up();
  ecc_overwrite_allowed = 1;
  serializer.mode = ReadyRandom;
  serializer.ready_percent = 60;
  trig.start(400);
  for (int k = 0; k < 6; k++) begin
    ecc_wait_reading(uniform(2000, 4000));
    ecc_fifo_double_ahead();
  end
  ecc_traffic();
  ecc_drain();

  // When the FIFO is empty, the slot after the last one read can hold a
  // stale entry from before a rebuild, which is written again unread. Each
  // flip lost that way is made again in the last triggers.
  trig.start(100);
  repeat (ecc_overwritten) ecc_fifo_double_ahead();
  ecc_traffic();
  ecc_end();
  if (ecc_doubles_read[EccFifo] != 6) tb_error($sformatf("%0d of 6 flipped FIFO entries were read", ecc_doubles_read[EccFifo]));
endtask

// E1: a descriptor double error strands its chain. Once the chip's stored
// fragments have gone, the charge moves to lost and the idle buffer rebuilds,
// so the chip fills 120 of its 128 guaranteed pages with no region cut.
task automatic test_ecc_double_descriptor();
  int unsigned lost, status;
  int fill = 8;
  void'($value$plusargs("guarantee_fill=%d", fill));
  bring_up();
  set_quota(128);
  serializer.hold = 1;
  // Chip 1 stores small fragments, whose descriptors the scheduler fetches
  // ahead of the held uplink, and a 16-page one behind them, entry 8 after
  // reset. The scheduler holds up to four events, so eight keep the big
  // one's descriptor unread.
  ecc_overwrite_allowed = 1;
  only_chip(1, 4, 2);
  run_triggers(8);
  only_chip(1, 140, 8);
  run_triggers(1);
  while (!chips_idle()) wait_cycles(10);
  wait_cycles(200);
  begin
    int address[$] = '{NumChips * int'((accepts_since_reset - 1) % 64) + 1};
    ecc_double_first_unread(EccDescriptor, address);
  end
  for (int sent = 0; sent < 9 && ecc_doubles_read[EccDescriptor] == 0; sent++) ecc_send_events(1);
  wait_cycles(50);
  reg_read(RegStatus, status);
  reg_read(RegPagesLost, lost);
  $display("ecc_double_descriptor: after the lost descriptor STATUS 0x%08h PAGES_LOST %0d", status, lost);
  if (ecc_doubles_read[EccDescriptor] != 1) tb_error("the flipped descriptor was not read");
  serializer.hold = 0;
  drain();
  expect_register(RegPagesLost, 32'h3FF, 0, "PAGES_LOST at idle");
  ecc_lost_idle();
  // The full guarantee again: 8 fragments of 15 pages each, stored at once.
  // Each takes about 470 cycles on the link, so the triggers are spaced and
  // the deadline is far, or a fragment queued in the chip would be cut by it.
  set_timeout(30000);
  serializer.hold = 1;
  only_chip(1, 131, 8);
  trig.mean_gap = 700.0;
  trig.min_gap = 600;
  ecc_run_triggers(fill);
  while (!chips_idle()) wait_cycles(10);
  wait_cycles(200);
  expect_register(RegStatus, 1 << StatusGuaranteeAtRisk, 0, "STATUS.GUARANTEE_AT_RISK");
  serializer.hold = 0;
  trig.mean_gap = 80.0;
  trig.min_gap = 2;
  all_chips_nominal();
  ecc_run_triggers(50);
  ecc_end();
  expect_counter_value(1, CntRegionsTruncated, 0, "REGIONS_TRUNCATED");
endtask

// E2: pages lost at a guarantee of 128, so the pool is empty and the
// guarantee at risk, then a rebuild forced with CTRL.RECLAIM in traffic,
// then every chip fills 120 pages
task automatic test_ecc_reclaim();
  int unsigned lost, status, ctrl;
  longint start;
  bring_up();
  set_quota(128);
  ecc_run_triggers(60);
  wait_cycles(400);
  // A held event keeps the buffer from being idle
  serializer.hold = 1;
  only_chip(0, 40, 4);
  run_triggers(1);
  all_chips_nominal();
  trig.start(40);
  ecc_overwrite_allowed = 1;
  for (int k = 0; k < 3; k++) begin
    ecc_fifo_double_ahead();
    wait_cycles(100);
  end
  start = cycle;
  do begin
    wait_cycles(50);
    reg_read(RegPagesLost, lost);
  end while (lost < 3 && cycle - start < 40000);
  reg_read(RegStatus, status);
  $display("ecc_reclaim: PAGES_LOST %0d STATUS 0x%08h", lost, status);
  if (lost != 3) tb_error($sformatf("PAGES_LOST %0d, expected 3", lost));
  if (!status[StatusGuaranteeAtRisk]) tb_error("STATUS.GUARANTEE_AT_RISK clear with pages lost and an empty pool");
  // Reclaim in traffic: busy holds the timing system until the rebuild
  reg_write(RegCtrl, CtrlReclaim);
  wait_cycles(4);
  if (vif.busy !== 1'b1) tb_error("busy low with CTRL.RECLAIM set");
  serializer.hold = 0;
  start = cycle;
  do begin
    wait_cycles(20);
    reg_read(RegCtrl, ctrl);
  end while ((ctrl & CtrlReclaim) != 0 && cycle - start < 40000);
  if ((ctrl & CtrlReclaim) != 0) tb_error("CTRL.RECLAIM never cleared");
  gm_ecc_self_cleared(1, 0);
  expect_register(RegPagesLost, 32'h3FF, 0, "PAGES_LOST after the rebuild");
  expect_register(RegStatus, 1 << StatusGuaranteeAtRisk, 0, "STATUS.GUARANTEE_AT_RISK after the rebuild");
  ecc_traffic();
  ecc_drain();
  // Every chip fills 120 pages while the uplink is held, with the deadline
  // far so that no fragment queued in a chip is cut by it
  set_timeout(30000);
  serializer.hold = 1;
  trig.honour_busy = 0;
  for (int c = 0; c < NumChips; c++) begin
    chips[c].fixed_regions = 105;
    chips[c].clone_source = null;
    chips[c].fixed_hits = 8;
    chips[c].padding_percent = 0;
  end
  trig.mean_gap = 800.0;
  trig.min_gap = 500;
  ecc_run_triggers(10);
  while (!chips_idle()) wait_cycles(10);
  wait_cycles(200);
  serializer.hold = 0;
  trig.mean_gap = 80.0;
  trig.min_gap = 2;
  trig.honour_busy = 1;
  ecc_end();
  for (int c = 0; c < NumChips; c++) expect_counter_value(c, CntRegionsTruncated, 0, "REGIONS_TRUNCATED");
endtask

// E5: a counter clear while a page is lost leaves PAGES_LOST, and the sum
// of free and lost pages holds once idle
task automatic test_ecc_clear_lost();
  int unsigned lost, occupancy;
  bring_up();
  ecc_run_triggers(60);
  wait_cycles(400);
  serializer.hold = 1;
  only_chip(2, 40, 4);
  run_triggers(1);
  all_chips_nominal();
  trig.start(30);
  ecc_overwrite_allowed = 1;
  ecc_fifo_double_ahead();
  while (ecc_doubles_read[EccFifo] == 0 && trig.remaining > 0) wait_cycles(10);
  wait_cycles(20);
  while (trig.remaining > 0) wait_cycles(10);
  while (!chips_idle()) wait_cycles(10);
  wait_cycles(100);
  reg_read(RegPagesLost, lost);
  if (lost != 1) tb_error($sformatf("PAGES_LOST %0d before the clear, expected 1", lost));
  expect_register(RegStatus, 1 << StatusEccFatal, 1 << StatusEccFatal, "STATUS.ECC_FATAL before the clear");
  reg_write(RegCtrl, 32'h2);
  gm_counter_clear_at(cycle);
  wait_cycles(4);
  expect_register(RegPagesLost, 32'h3FF, 1, "PAGES_LOST after the clear");
  expect_register(RegStatus, 1 << StatusEccFatal, 0, "STATUS.ECC_FATAL after the clear");
  expect_register(RegEccErrorInfo, 32'hFFFF_FFFF, 0, "ECC_ERROR_INFO after the clear");
  expect_register(RegEccUncorrectable, 32'hFFFF_FFFF, 0, "ECC_UNCORRECTABLE after the clear");
  reg_read(RegOccupancy, occupancy);
  if (occupancy[25:16] < 1) tb_error($sformatf("OCCUPANCY shows %0d used pages with one lost", occupancy[25:16]));
  ecc_cleared();
  board.monitor_words = 0;
  board.monitor_packets = 0;
  serializer.hold = 0;
  ecc_end();
endtask

// E7: chains end on one edge (four identical fragments read back to back
// and spares handed back together) with a page lost, then the same with
// nothing lost, where PAGES_LOST must stay zero on every read
task automatic test_ecc_release_race();
  int unsigned lost;
  int nonzero = 0;
  bring_up();
  for (int c = 0; c < NumChips; c++) begin
    chips[c].latency_min = 40;
    chips[c].latency_max = 40;
    chips[c].padding_percent = 0;
    if (c > 0) chips[c].clone_source = chips[0];
  end
  chips[0].mean_regions = 14.0;
  ecc_overwrite_allowed = 1;
  trig.start(200);
  for (int k = 0; k < 4; k++) begin
    ecc_wait_reading(uniform(1500, 3000));
    ecc_fifo_double_ahead();
  end
  ecc_traffic();
  drain();
  expect_register(RegPagesLost, 32'h3FF, 0, "PAGES_LOST at idle after the lost page");
  trig.start(300);
  while (trig.remaining > 0 || !chips_idle()) begin
    wait_cycles(37);
    reg_read(RegPagesLost, lost);
    if (lost != 0) nonzero++;
  end
  if (nonzero != 0) tb_error($sformatf("PAGES_LOST read non-zero %0d times with nothing injected", nonzero));
  ecc_end();
endtask

// A double error in the head event's data while the uplink stalls
task automatic test_ecc_head_stall();
  bring_up();
  for (int k = 0; k < 4; k++) begin
    int logged[$];
    serializer.hold = 1;
    only_chip(k, 30, 4);
    `GLD_ECC_DATA0.set_write_log(1);
    run_triggers(3);
    while (!chips_idle()) wait_cycles(10);
    wait_cycles(100);
    // The head event's words were stored first. The reader may have fetched
    // the first of them for the held uplink, so take the first still unread.
    logged = `GLD_ECC_DATA0.write_log;
    `GLD_ECC_DATA0.set_write_log(0);
    ecc_double_first_unread(EccBuffer, logged);
    wait_cycles(500);
    serializer.mode = ReadyStalls;
    serializer.hold = 0;
    ecc_wait_reading(3000);
    serializer.mode = ReadyAlways;
  end
  all_chips_nominal();
  ecc_run_triggers(50);
  ecc_end();
  if (ecc_doubles_read[EccBuffer] != 4 - ecc_partial_doubles)
    tb_error($sformatf("%0d of %0d double errors in full words were read", ecc_doubles_read[EccBuffer],
                       4 - ecc_partial_doubles));
endtask

// A double error in a fragment of a chip that is quarantined while it writes
task automatic test_ecc_quarantine();
  gld_fragment open;
  bring_up();
  lenient_health();
  for (int k = 0; k < 3; k++) begin
    int logged[$];
    longint start;
    only_chip(2, 30, 8);
    trig.start(6);
    `GLD_ECC_DATA0.set_write_log(1);
    wait_open_fragment(2, open);
    start = cycle;
    while (`GLD_ECC_DATA0.write_log.size() < 3 && cycle - start < 400) @(posedge clk);
    logged = `GLD_ECC_DATA0.write_log;
    `GLD_ECC_DATA0.set_write_log(0);
    ecc_double_first_unread(EccBuffer, logged);
    reg_write(RegCtrl, 32'h0004_0000);
    ecc_traffic();
    drain();
    reg_write(RegCtrl, 32'h0000_0000);
    reg_write(RegCtrl, 32'h0040_0000);
    chips[2].rejoin_armed = 1;
    chips[2].rejoin_armed_at = cycle;
    all_chips_nominal();
    ecc_run_triggers(20);
    drain();
  end
  ecc_end();
  if (ecc_doubles_read[EccBuffer] != 3 - ecc_partial_doubles)
    tb_error($sformatf("%0d of %0d double errors in full words were read", ecc_doubles_read[EccBuffer],
                       3 - ecc_partial_doubles));
endtask

// Single and double flips in buffer words and descriptors, `double_percent`
// of them double, with a flip due about every `every` cycles
task automatic ecc_mixed_loop(int every, int double_percent, int across_percent, bit buffer = 1, bit descriptor = 1,
                              bit link = 0, bit fifo = 0);
  forever begin
    int target, count;
    bit across, any_word;
    repeat (uniform(every / 2, every + every / 2)) @(posedge clk);
    if (!ecc_random_on) continue;
    ecc_wait_flip_point();
    if (!ports_working()) continue;
    target = $urandom_range(1) ? EccBuffer : EccDescriptor;
    if (!buffer) target = EccDescriptor;
    if (!descriptor) target = EccBuffer;
    if ((link || fifo) && $urandom_range(2) == 0) target = link && (!fifo || $urandom_range(1)) ? EccLink : EccFifo;
    count = $urandom_range(99) < double_percent ? 2 : 1;
    across = target == EccBuffer && count == 1 && $urandom_range(99) < across_percent;
    any_word = target == EccBuffer && ecc_any_word();
    // An entry that a reader decodes is unread only from the write that
    // chains its page until the walk reaches it, so we wait up to one flip
    // period for such an entry
    if (target == EccLink) begin
      for (int waited = 0; waited < every && ecc_pick_link() < 0; waited++) ecc_wait_flip_point();
      if (!ecc_random_on || !ports_working()) continue;
    end
    // A full buffer word waits unread only while its event queues, so we
    // also wait up to one flip period for one
    if (target == EccBuffer && !any_word) begin
      for (int waited = 0; waited < every && ecc_pick_full_buffer() < 0; waited++) ecc_wait_flip_point();
      if (!ecc_random_on || !ports_working()) continue;
    end
    // A random FIFO entry is seldom read before it is written again, so
    // take the one the allocator reads next
    if (target == EccFifo && ecc_fifo_ahead() >= 0) void'(ecc_flip_random(target, count, 0, ecc_fifo_ahead()));
    else if (target != EccFifo) void'(ecc_flip_random(target, count, across, -1, any_word));
  end
endtask

// Flips in the buffer words and descriptors of events on both uplinks, with
// the even map and each uplink under its own backpressure. The model follows
// every flip read to the event that shows it, which gives its uplink.
task automatic test_ecc_up2_random();
  int every = 120, double_percent = 30, across = 15, triggers = 1200;
  int unsigned map = 32'hAAAA;
  int buffer = 1, descriptor = 1, link = 0, fifo = 0;
  int shown[NumUplinks][4];
  int kinds[4] = '{FollowedSingleBuffer, FollowedDoubleBuffer, FollowedSingleDescriptor, FollowedDoubleDescriptor};
  string kind_names[4] = '{"corrected buffer words", "double errors in buffer words", "corrected descriptors",
                           "double errors in descriptors"};
  void'($value$plusargs("ecc_every=%d", every));
  void'($value$plusargs("ecc_double_percent=%d", double_percent));
  void'($value$plusargs("triggers=%d", triggers));
  void'($value$plusargs("ecc_map=%h", map));
  void'($value$plusargs("ecc_buffer=%d", buffer));
  void'($value$plusargs("ecc_descriptor=%d", descriptor));
  void'($value$plusargs("ecc_link=%d", link));
  void'($value$plusargs("ecc_fifo=%d", fifo));
  bring_up();
  set_map(map);
  uplinks_random(60, 45);
  chips[3].mean_regions = 10.0;
  // A lost descriptor leaves its fragment's flipped buffer words unread
  ecc_overwrite_allowed = 1;
  ecc_follow_singles = 1;
  trig.start(triggers);

  // No flip in the first 1000 cycles, so that PAGES_LOST has reads where it
  // must be zero before the first lost descriptor
  ecc_wait_reading(1000, 100);
  ecc_random_on = 1;
  fork
    ecc_mixed_loop(every, double_percent, across, buffer != 0, descriptor != 0, link != 0, fifo != 0);
  join_none
  ecc_traffic();
  ecc_random_on = 0;
  ecc_end();
  expect_events_on({map != 0, map != 32'hFFFF}, "flips in buffer words and descriptors");
  foreach (shown[u]) begin
    int total = 0;
    foreach (kinds[k]) begin
      shown[u][k] = gm_ecc_flips_shown(u, kinds[k]);
      total += shown[u][k];
    end
    $display("ecc: uplink %0d events took %0d flips: %0d %s, %0d %s, %0d %s, %0d %s", u, total, shown[u][0],
             kind_names[0], shown[u][1], kind_names[1], shown[u][2], kind_names[2], shown[u][3], kind_names[3]);
    if (total == 0 && (u == 1 ? map != 0 : map != 32'hFFFF))
      tb_error($sformatf("no flip was read for an event of uplink %0d", u));
  end
  foreach (kinds[k])
    if (shown[0][k] + shown[1][k] == 0 && (k < 2 ? buffer : descriptor) != 0)
      tb_error($sformatf("no %s reached an event", kind_names[k]));
  if (link != 0 && ecc_doubles_read[EccLink] == 0) tb_error("no double error in a link entry was read");
  if (link != 0 && ecc_link_doubles_decoded == 0) tb_error("no double error in a link entry was decoded");
  if (fifo != 0 && ecc_doubles_read[EccFifo] == 0) tb_error("no double error in a returned-page FIFO entry was read");
endtask
