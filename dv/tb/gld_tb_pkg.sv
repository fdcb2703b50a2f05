// Testbench classes of gld_top: chip, timing, serializer and APB models, and the scoreboard
package gld_tb_pkg;

  // Reference model
  import "DPI-C" function void gm_reset(input longint cycle);
  import "DPI-C" function void gm_uplinks(input int count);
  import "DPI-C" function int gm_monitor_start(input int uplink, input longint cycle);
  import "DPI-C" function void gm_event_cut(input int id, input int uplink);
  import "DPI-C" function int gm_uplink_of(input int id);
  import "DPI-C" function longint gm_event_deadline();
  import "DPI-C" function int gm_event_fragment(input int chip);
  import "DPI-C" function int gm_status_events(input int uplink_count, input int unsigned counts[],
                                               input longint cycle);
  import "DPI-C" function void gm_strict_truncation(input int chip, input int strict);
  import "DPI-C" function int gm_errors();
  import "DPI-C" function int gm_apb_write(input longint cycle, input int address, input int data,
                                           input int strobe, input int actual_error);
  import "DPI-C" function void gm_uplink_held(input int held);
  import "DPI-C" function void gm_allow_health_quarantine(input int chip);
  import "DPI-C" function int gm_apb_read(input int address, output int value, output int error);
  import "DPI-C" function void gm_accept(input longint cycle, input int id, input int bcid,
                                         input int outstanding);
  import "DPI-C" function int gm_fragment_new(input int chip, input int tag, input int bcid,
                                              input int truth_id, input int header_lost);
  import "DPI-C" function void gm_fragment_header(input int handle, input longint cycle);
  import "DPI-C" function void gm_fragment_block(input int handle, input longint payload);
  import "DPI-C" function void gm_fragment_trailer(input int handle, input longint cycle,
                                                   input longint payload, input int lockloss);
  import "DPI-C" function int gm_expect_event(input int unsigned actual[], input int actual_length,
                                              output int unsigned expected[], input longint cycle,
                                              input int uplink);
  import "DPI-C" function int unsigned gm_crc32_words(input int unsigned words[], input int count);
  import "DPI-C" function int unsigned gm_crc32_bytes(input byte unsigned bytes[], input int count);
  import "DPI-C" function int gm_check_chip_counters(input int chip, input int unsigned values[]);
  import "DPI-C" function void gm_expect_counter(input int chip, input int which, input longint low,
                                                 input longint high);
  import "DPI-C" function void gm_expect_lockloss_trailer(input int chip, input longint low,
                                                          input longint high);
  import "DPI-C" function void gm_loose_counters(input int chip);
  import "DPI-C" function int gm_check_global_counters(input int accepted, input int rejected,
                                                       input int unsigned sent[], input int unsigned words[],
                                                       input int unsigned discarded[],
                                                       input int unsigned other_words[]);
  import "DPI-C" function void gm_expect_quarantine(input int chip, input longint low,
                                                    input longint high);
  import "DPI-C" function void gm_expect_rejoin(input int chip, input longint low, input longint high,
                                                input int offset);
  import "DPI-C" function int gm_resync_pulse(input int chip, input longint cycle);
  import "DPI-C" function int gm_rejoin_header(input int chip, input longint cycle, input int bcid);
  import "DPI-C" function int gm_fragment_extended_id(input int handle);
  import "DPI-C" function void gm_reset_counters();
  import "DPI-C" function void gm_counter_clear_at(input longint cycle);
  import "DPI-C" function void gm_fragment_sent_record(input int handle, input int index, input int address,
                                                       input int hitmap, input int tots);
  import "DPI-C" function int gm_fragment_crc_error(input int handle);
  import "DPI-C" function int gm_fragment_records(input int handle);
  import "DPI-C" function void gm_fragment_lockloss(input int handle, input longint cycle);
  import "DPI-C" function void gm_ecc_buffer_double(input int unsigned value[], input int unsigned mask[],
                                                    input longint cycle);
  import "DPI-C" function int gm_ecc_link_read(input int unsigned first[], input int is_double,
                                               input longint cycle);
  import "DPI-C" function int gm_ecc_link_outcome(input int id);
  import "DPI-C" function void gm_ecc_descriptor_double(input int entry, input int chip, input longint cycle);
  import "DPI-C" function void gm_ecc_buffer_single(input int unsigned value[], input longint cycle);
  import "DPI-C" function void gm_ecc_descriptor_single(input int entry, input int chip, input longint cycle);
  import "DPI-C" function int gm_ecc_flips_shown(input int uplink, input int kind);
  import "DPI-C" function int gm_ecc_doubles_unseen();
  import "DPI-C" function int gm_ecc_buffer_place(input int unsigned value[], output int unsigned id,
                                                  output int uplink);
  import "DPI-C" function void gm_ecc_self_cleared(input int ctrl, input int inject);

  localparam int NumChips = 4;
  localparam int EventTime = 80;
  localparam int NumUplinks = 2;

  // The top with one uplink has no uplink registers and a six-word status packet
`ifdef GLD_TB_ONE_UPLINK
  localparam int UplinksBuilt = 1;
`else
  localparam int UplinksBuilt = 2;
`endif
  localparam int StatusLength = UplinksBuilt > 1 ? 7 : 6;

  // Register map
  localparam int RegId = 'h000;
  localparam int RegCtrl = 'h004;
  localparam int RegStatus = 'h008;
  localparam int RegOccupancy = 'h00C;
  localparam int RegTimeout = 'h010;
  localparam int RegFilter = 'h014;
  localparam int RegQuota = 'h018;
  localparam int RegCredit = 'h01C;
  localparam int RegBusyPages = 'h020;
  localparam int RegBusyEntries = 'h024;
  localparam int RegStatusPeriod = 'h028;
  localparam int RegHealth = 'h02C;
  localparam int RegLockLossLimit = 'h030;
  localparam int RegUplinkMap = 'h034;
  localparam int RegEccInject = 'h040;
  localparam int RegEccErrorInfo = 'h044;
  localparam int RegPagesLost = 'h048;
  localparam int RegUplinkCtrl = 'h04C;
  localparam int RegTriggersAccepted = 'h080;
  localparam int RegTriggersRejected = 'h084;
  localparam int RegEventsSent = 'h088;
  localparam int RegUplinkWords = 'h08C;
  localparam int RegBusyCycles = 'h090;
  localparam int RegMonitorPackets = 'h094;
  localparam int RegTmrCorrections = 'h098;
  localparam int RegEccCorrected = 'h09C;
  localparam int RegEccUncorrectable = 'h0A0;
  localparam int RegEventsSent1 = 'h0A4;
  localparam int RegUplinkWords1 = 'h0A8;
  localparam int RegEventsDiscarded0 = 'h0AC;
  localparam int RegEventsDiscarded1 = 'h0B0;
  localparam int RegChipCounters = 'h100;
  localparam int RegCam = 'h400;
  localparam int NumChipCounters = 19;

  // Chip counter numbers
  localparam int CntLockLosses = 0;
  localparam int CntBitErrors = 1;
  localparam int CntCrcErrors = 2;
  localparam int CntRegionsReceived = 3;
  localparam int CntRegionsMasked = 4;
  localparam int CntRegionsTruncated = 5;
  localparam int CntRegionsDropped = 6;
  localparam int CntFragmentsLate = 7;
  localparam int CntFragmentsDuplicate = 8;
  localparam int CntFragmentsUnmatched = 9;
  localparam int CntFragmentsDesync = 10;
  localparam int CntFragmentsQuarantined = 11;
  localparam int CntFragmentsTruncated = 12;
  localparam int CntFragmentsLost = 13;
  localparam int CntDataOutside = 14;
  localparam int CntTimeouts = 15;
  localparam int CntQuarantines = 16;
  localparam int CntReadbackOverflows = 17;
  localparam int CntFragmentsCorrupted = 18;

  // CTRL and STATUS bits of error correction
  localparam int CtrlReclaim = 'h10;
  localparam int StatusEccFatal = 4;
  localparam int StatusGuaranteeAtRisk = 5;

  // Chip link
  localparam bit [1:0] SyncData = 2'b10;
  localparam bit [1:0] SyncControl = 2'b01;
  localparam bit [7:0] TypeIdle = 8'h1E;
  localparam bit [7:0] TypeHeader = 8'h78;
  localparam bit [7:0] TypeTrailer = 8'hB4;
  localparam bit [7:0] TypeReadback = 8'hD2;

  localparam int LocklossNone = 0;
  localparam int LocklossNextHeader = 1;
  localparam int LocklossSameTrailer = 2;
  localparam int LocklossOtherTrailer = 3;
  localparam int GarbageBlocks = 31;
  localparam int RelockIdleBlocks = 400;

  int error_count;
  int error_print_limit = 40;

  function automatic void tb_error(string text);
    error_count++;
    if (error_count <= error_print_limit) $display("ERROR: %s", text);
  endfunction

  function automatic int unsigned uniform(int unsigned low, int unsigned high);
    return low + ($urandom % (high - low + 1));
  endfunction

  function automatic int poisson(real mean);
    real limit = $exp(-mean);
    real product = 1.0;
    int k = 0;
    do begin
      k++;
      product = product * (real'($urandom) / 4294967296.0);
    end while (product > limit);
    return k - 1;
  endfunction

  typedef struct {
    int unsigned address;
    int unsigned hitmap;
    bit [31:0]   tots;
  } record_t;

  typedef struct {
    bit [1:0]  sync;
    bit [63:0] payload;
    int        kind;
    int        fragment;
  } block_t;

  localparam int KindIdle = 0;
  localparam int KindHeader = 1;
  localparam int KindData = 2;
  localparam int KindTrailer = 3;
  localparam int KindReadback = 4;
  localparam int KindGarbage = 5;

  // One fragment as the chip will send it
  class gld_fragment;
    int unsigned l1id;
    int unsigned tag;
    int unsigned bcid;
    record_t     records[$];
    longint      ready;
    int          handle = -1;
    int          padding_percent = 10;
    bit          bad_crc;
    int          lockloss_after = -1;
    int          lockloss_mode;
    int          idle_inside;
    bit          send_twice;
    bit          header_lost;
    bit          silent;
    bit          bit_error_before;
    longint      header_cycle = -1;
    longint      trailer_cycle = -1;
    bit [63:0]   trailer_payload;
    int          received_records;
  endclass

  class gld_chip;
    virtual gld_tb_if vif;
    int index;

    // Hit model
    real mean_regions = 4.0;
    int  max_regions = 0;
    int  latency_min = 20;
    int  latency_max = 60;
    int  tag_offset;
    int  padding_percent = 10;
    int  valid_percent = 100;

    // Error knobs applied to the next accepts
    int  skip_next;
    bit  babble;
    bit  silent;
    int  bad_crc_next;
    int  lockloss_next = -1;
    int  lockloss_mode_next;
    int  duplicate_next;
    bit  corrupt_next_header;
    int  extra_latency_next;

    // Chip's own trigger counter, which gives the tags
    int unsigned counter;
    bit          counter_valid;

    gld_fragment pending[$];
    gld_fragment sent[$];
    gld_fragment last_built;
    block_t      blocks[$];
    bit [57:0]   scrambler;
    bit [191:0]  bits;
    int          bit_count;
    longint      bits_out;
    longint      bits_in;
    typedef struct {
      longint last_bit;
      int kind;
      gld_fragment fragment;
    } mark_t;
    mark_t marks[$];
    int    readbacks_sent;
    // passed: the uplinks that have since sent a newer readback of this chip
    typedef struct {
      int unsigned address;
      int unsigned data;
      bit [1:0]    passed;
    } readback_t;
    readback_t readback_queue[$];
    readback_t readback_sent[$];
    int fragments_sent;
    int regions_sent;
    bit corrupting;
    // Fixed size, because open-array DPI arguments must not be dynamic
    byte unsigned crc_bytes[65536];
    gld_fragment marks_pending[$];
    gld_fragment trailers_pending[$];
    gld_fragment lost_pending[$];
    int unsigned address_base;
    int unsigned address_mask = 'h7FFF;
    gld_chip clone_source;
    int fixed_regions = -1;
    int fixed_hits = 0;
    // Uniform record counts from regions_low to regions_high where regions_low is not negative,
    // and the share of accepts in percent for which the chip sends nothing
    int regions_low = -1;
    int regions_high = 0;
    int silent_percent = 0;
    bit rejoin_armed;
    longint rejoin_armed_at;
    int rejoins;
    longint rejoin_header_cycle = -1;
    longint resync_pulse_cycle = -1;
    // Every fragment built, for the checks at the end of a test
    gld_fragment built[$];

    function new(virtual gld_tb_if vif, int index);
      this.vif = vif;
      this.index = index;
      scrambler = '1;
    endfunction

    // Fragment content from the hit model
    function void fill_records(gld_fragment f);
      int n;
      if (clone_source != null) begin
        f.records = clone_source.last_records;
        return;
      end
      if (babble) n = max_regions > 0 ? max_regions : 60;
      else if (fixed_regions >= 0) n = fixed_regions;
      else if (regions_low >= 0) n = uniform(regions_low, regions_high);
      else n = poisson(mean_regions);
      if (max_regions > 0 && n > max_regions) n = max_regions;
      for (int r = 0; r < n; r++) begin
        record_t rec;
        rec.address = (address_base | ($urandom & address_mask)) & 'h7FFF;
        rec.hitmap = babble ? 8'hFF : uniform(1, 255);
        if (fixed_hits > 0) begin
          rec.hitmap = 0;
          while ($countones(rec.hitmap) < fixed_hits) rec.hitmap[$urandom_range(7)] = 1'b1;
        end
        rec.tots = $urandom;
        for (int p = 0; p < 8; p++) if (!rec.hitmap[p]) rec.tots[4*p+:4] = 0;
        f.records.push_back(rec);
      end
      last_records = f.records;
    endfunction

    record_t last_records[$];

    // An L1 accept as the chip sees it
    function gld_fragment accept(int unsigned l1id, int unsigned bcid, longint cycle);
      gld_fragment f;
      if (!counter_valid) begin
        counter = l1id;
        counter_valid = 1;
      end
      if (skip_next > 0) begin
        skip_next--;
        return null;
      end
      f = new();
      f.l1id = l1id;
      f.tag = (counter + tag_offset) & 'hFF;
      counter++;
      f.bcid = bcid;
      f.padding_percent = padding_percent;
      fill_records(f);
      f.ready = cycle + uniform(latency_min, latency_max) + extra_latency_next;
      extra_latency_next = 0;
      if (pending.size() > 0 && pending[$].ready > f.ready) f.ready = pending[$].ready;
      if (bad_crc_next > 0) begin
        f.bad_crc = 1;
        bad_crc_next--;
      end
      if (lockloss_next >= 0) begin
        f.lockloss_after = lockloss_next;
        f.lockloss_mode = lockloss_mode_next;
        lockloss_next = -1;
      end
      if (duplicate_next > 0) begin
        f.send_twice = 1;
        duplicate_next--;
      end
      f.silent = silent || (silent_percent > 0 && $urandom_range(99) < silent_percent);
      pending.push_back(f);
      return f;
    endfunction

    // The chip drops everything it has not started and counts anew. A header that has not
    // wholly left by then carries the old count and arrives after the request, so the block
    // takes its offset from it. The chip then keeps counting as before, which is what the
    // specification asks of a chip that sends part of a queued fragment after the request.
    function void resync(int unsigned new_counter);
      pending.delete();
      if (!header_going_out()) counter = new_counter;
    endfunction

    function bit header_going_out();
      if (marks_pending.size() > 0) return 1;
      foreach (marks[i]) if (marks[i].kind == KindHeader) return 1;
      return 0;
    endfunction

    function void flush();
      pending.delete();
      blocks.delete();
      marks.delete();
      marks_pending.delete();
      trailers_pending.delete();
      lost_pending.delete();
      corrupting = 0;
      corrupt_next_header = 0;
      bit_count = 0;
      bits = '0;
      bits_out = 0;
      bits_in = 0;
    endfunction

    function void queue_readback(int unsigned address, int unsigned data);
      readback_t r;
      r.address = address & 'hFFFF;
      r.data = data;
      r.passed = '0;
      readback_queue.push_back(r);
    endfunction

    function block_t control_block(bit [63:0] payload, int kind, int fragment);
      block_t b;
      b.sync = SyncControl;
      b.payload = payload;
      b.kind = kind;
      b.fragment = fragment;
      return b;
    endfunction

    function block_t idle_block();
      return control_block({56'b0, TypeIdle}, KindIdle, -1);
    endfunction

    function block_t garbage_block(int n);
      block_t b;
      b.sync = n[0] ? 2'b00 : 2'b11;
      b.payload = {$urandom, $urandom};
      b.kind = KindGarbage;
      b.fragment = -1;
      return b;
    endfunction

    // Records packed into data blocks with both padding rules
    function void pack_records(gld_fragment f, ref bit [63:0] data[$]);
      bit [63:0] current = '0;
      int position = 0;
      bit open = 0;
      foreach (f.records[r]) begin
        record_t rec = f.records[r];
        bit [54:0] stream = '0;
        int length = 23;
        stream[14:0] = rec.address[14:0];
        stream[22:15] = rec.hitmap[7:0];
        for (int p = 0; p < 8; p++) begin
          if (rec.hitmap[p]) begin
            stream[length+:4] = rec.tots[4*p+:4];
            length += 4;
          end
        end
        if (open && 64 - position < 23) begin
          data.push_back(current);
          current = '0;
          position = 0;
          open = 0;
        end
        // A padding record ends the block early
        if (open && position > 0 && $urandom_range(99) < f.padding_percent) begin
          current[position+:15] = $urandom;
          data.push_back(current);
          current = '0;
          position = 0;
          open = 0;
        end
        for (int i = 0; i < length; i++) begin
          if (position == 64) begin
            data.push_back(current);
            current = '0;
            position = 0;
          end
          current[position] = stream[i];
          position++;
          open = 1;
        end
        if (position == 64) begin
          data.push_back(current);
          current = '0;
          position = 0;
          open = 0;
        end
      end
      if (open) data.push_back(current);
    endfunction

    longint cycle_now;

    function void build_fragment(gld_fragment f);
      bit [63:0] header = '0;
      bit [63:0] trailer = '0;
      bit [63:0] data[$];
      int unsigned crc;
      int handle;
      int received_blocks;

      header[7:0] = TypeHeader;
      header[15:8] = f.tag[7:0];
      header[27:16] = f.bcid[11:0];
      pack_records(f, data);
      for (int k = 0; k < 8; k++) crc_bytes[k] = header[8*k+:8];
      foreach (data[b]) for (int k = 0; k < 8; k++) crc_bytes[8 + 8 * b + k] = data[b][8*k+:8];
      crc = gm_crc32_bytes(crc_bytes, 8 + 8 * data.size());
      if (f.bad_crc) crc = crc ^ 32'h0000_0100;
      trailer[7:0] = TypeTrailer;
      trailer[23:8] = f.records.size();
      trailer[31:24] = f.tag[7:0];
      trailer[63:32] = crc;
      f.trailer_payload = trailer;

      f.header_lost = corrupt_next_header;
      handle = gm_fragment_new(index, f.tag, f.bcid, f.l1id, f.header_lost);
      f.handle = handle;
      received_blocks = f.lockloss_after >= 0 && f.lockloss_after < data.size() ? f.lockloss_after
                                                                                : data.size();
      if (!f.header_lost) foreach (data[b]) if (b < received_blocks) gm_fragment_block(handle, data[b]);
      if (f.lockloss_after >= 0 && f.lockloss_mode != LocklossNone) gm_fragment_lockloss(handle, cycle_now);

      // An idle with an invalid sync header, a bit error while locked
      if (f.bit_error_before) begin
        block_t e = idle_block();
        e.sync = 2'b00;
        blocks.push_back(e);
      end

      // Header
      if (corrupt_next_header) begin
        block_t g = control_block(header, KindHeader, -1);
        g.sync = 2'b11;
        blocks.push_back(g);
        for (int i = 0; i < RelockIdleBlocks; i++) blocks.push_back(idle_block());
        corrupt_next_header = 0;
      end else begin
        blocks.push_back(control_block(header, KindHeader, 0));
        marks_pending.push_back(f);
      end
      for (int i = 0; i < f.idle_inside; i++) blocks.push_back(idle_block());

      // Data, with a lock loss inside if asked
      foreach (data[b]) begin
        block_t d;
        if (b == f.lockloss_after) begin
          for (int i = 0; i < GarbageBlocks; i++) blocks.push_back(garbage_block(i));
          if (f.lockloss_mode == LocklossOtherTrailer) corrupting = 1;
          else for (int i = 0; i < RelockIdleBlocks; i++) blocks.push_back(idle_block());
          if (f.lockloss_mode == LocklossNextHeader) break;
        end
        d.sync = corrupting ? 2'b00 : SyncData;
        d.payload = data[b];
        d.kind = KindData;
        d.fragment = handle;
        blocks.push_back(d);
      end
      if (f.lockloss_after >= 0 && f.lockloss_after >= data.size() && f.lockloss_mode != LocklossNone) begin
        for (int i = 0; i < GarbageBlocks; i++) blocks.push_back(garbage_block(i));
        if (f.lockloss_mode == LocklossOtherTrailer) corrupting = 1;
        else for (int i = 0; i < RelockIdleBlocks; i++) blocks.push_back(idle_block());
      end

      // Trailer
      if (!(f.lockloss_after >= 0 && f.lockloss_mode == LocklossNextHeader)) begin
        block_t t = control_block(trailer, KindTrailer, 1);
        if (corrupting) t.sync = 2'b11;
        blocks.push_back(t);
        if (!corrupting) trailers_pending.push_back(f);
      end else begin
        lost_pending.push_back(f);
      end
      if (corrupting) begin
        corrupting = 0;
        corrupt_next_header = 1;
        lost_pending.push_back(f);
      end
      f.received_records = 0;
    endfunction

    // Next block for the link
    function block_t next_block(longint cycle);
      cycle_now = cycle;
      if (blocks.size() == 0) begin
        if (pending.size() > 0 && pending[0].ready <= cycle) begin
          gld_fragment f = pending.pop_front();
          if (f.silent) return idle_block();
          build_fragment(f);
          sent.push_back(f);
          built.push_back(f);
          last_built = f;
          fragments_sent++;
          regions_sent += f.records.size();
          if (f.send_twice) begin
            gld_fragment again = new();
            again.l1id = f.l1id;
            again.tag = f.tag;
            again.bcid = f.bcid;
            again.records = f.records;
            again.padding_percent = f.padding_percent;
            again.ready = cycle;
            again.bit_error_before = 1;
            pending.push_front(again);
          end
        end else if (readback_queue.size() > 0) begin
          readback_t r = readback_queue.pop_front();
          readback_sent.push_back(r);
          return control_block({r.data, 8'h00, r.address[15:0], TypeReadback}, KindReadback, -1);
        end else begin
          return idle_block();
        end
      end
      return blocks.pop_front();
    endfunction

    function void append_block(block_t b);
      bit [65:0] word = '0;
      bit [57:0] s = scrambler;
      word[1:0] = b.sync;
      for (int i = 0; i < 64; i++) begin
        bit out = b.payload[i] ^ s[38] ^ s[57];
        word[2+i] = out;
        s = {s[56:0], out};
      end
      scrambler = s;
      for (int i = 0; i < 66; i++) bits[bit_count+i] = word[i];
      bit_count += 66;
      bits_in += 66;
      if (b.kind == KindHeader && b.fragment == 0) begin
        mark_t m;
        m.last_bit = bits_in - 1;
        m.kind = KindHeader;
        m.fragment = marks_pending.pop_front();
        marks.push_back(m);
      end
      if (b.kind == KindTrailer && b.fragment == 1 && trailers_pending.size() > 0) begin
        mark_t m;
        m.last_bit = bits_in - 1;
        m.kind = KindTrailer;
        m.fragment = trailers_pending.pop_front();
        marks.push_back(m);
      end
    endfunction

    // Drive the link word of the coming edge
    function void drive(longint cycle, bit in_reset);
      bit valid = valid_percent >= 100 || $urandom_range(99) < valid_percent;
      if (!valid) begin
        vif.link_valid[index] = 1'b0;
        vif.link_data[index] = $urandom;
        return;
      end
      while (bit_count < 16) append_block(next_block(cycle));
      vif.link_data[index] = bits[15:0];
      vif.link_valid[index] = 1'b1;
      bits = bits >> 16;
      bit_count -= 16;
      bits_out += 16;
      while (marks.size() > 0 && marks[0].last_bit < bits_out) begin
        mark_t m = marks.pop_front();
        if (m.kind == KindHeader) begin
          m.fragment.header_cycle = cycle;
          // Only a header after a resync_req pulse that came once the chip was armed can rejoin
          // it. A header whose BCID matches no single recent accept leaves the chip resyncing.
          if (rejoin_armed && cycle > rejoin_armed_at && resync_pulse_cycle >= rejoin_armed_at &&
              gm_rejoin_header(index, cycle, m.fragment.bcid)) begin
            rejoin_armed = 0;
            rejoins++;
            rejoin_header_cycle = cycle;
            gm_expect_rejoin(index, cycle + 4, cycle + 16, (m.fragment.tag - m.fragment.l1id) & 'hFF);
          end
          gm_fragment_header(m.fragment.handle, cycle);
        end else begin
          m.fragment.trailer_cycle = cycle;
          gm_fragment_trailer(m.fragment.handle, cycle, m.fragment.trailer_payload,
                              m.fragment.header_lost ? LocklossOtherTrailer :
                              m.fragment.lockloss_after >= 0 ? m.fragment.lockloss_mode : LocklossNone);
          // Our own packing against the model's unpacking
          if (!m.fragment.header_lost && m.fragment.lockloss_after < 0) begin
            foreach (m.fragment.records[r])
              gm_fragment_sent_record(m.fragment.handle, r, m.fragment.records[r].address,
                                      m.fragment.records[r].hitmap, m.fragment.records[r].tots);
            if (gm_fragment_records(m.fragment.handle) != m.fragment.records.size() ||
                gm_fragment_crc_error(m.fragment.handle) != m.fragment.bad_crc)
              tb_error($sformatf("self-check: chip %0d fragment of L1 ID 0x%08h unpacked with %0d records, CRC error %0d",
                                 index, m.fragment.l1id, gm_fragment_records(m.fragment.handle),
                                 gm_fragment_crc_error(m.fragment.handle)));
          end
        end
      end
      // Fragments whose trailer never arrives close at the next header
      while (lost_pending.size() > 0 && marks.size() == 0 && blocks.size() == 0) begin
        gld_fragment f = lost_pending.pop_front();
        if (f.trailer_cycle < 0) begin
          f.trailer_cycle = cycle;
          gm_fragment_trailer(f.handle, cycle, f.trailer_payload, LocklossNextHeader);
        end
      end
    endfunction

    function bit idle();
      return pending.size() == 0 && blocks.size() == 0 && marks.size() == 0;
    endfunction

    // The edge whose link word will carry the last bit of the next header
    // already on its way, or -1, with its fragment
    function longint next_header_edge(longint cycle, output gld_fragment f);
      f = null;
      foreach (marks[i]) begin
        if (marks[i].kind == KindHeader) begin
          f = marks[i].fragment;
          return cycle + (marks[i].last_bit - bits_out) / 16 + 1;
        end
      end
      return -1;
    endfunction
  endclass

  // Timing system: L1 accepts with exponential gaps
  class gld_trigger;
    virtual gld_tb_if vif;
    real    mean_gap = 80.0;
    int     min_gap = 2;
    bit     honour_busy = 1;
    int     busy_latency = 2;
    int     remaining;
    longint next_cycle;
    longint last_cycle = -100;
    int unsigned next_id = 32'h0000_1000;
    longint directed[$];
    bit     busy_history[$];
    longint accepts_sent;
    longint held_cycles;
    bit     hold;

    function new(virtual gld_tb_if vif);
      this.vif = vif;
    endfunction

    function int gap();
      real u = real'($urandom) / 4294967296.0;
      int g = int'(-mean_gap * $ln(1.0 - u));
      return g < min_gap ? min_gap : g;
    endfunction

    function void start(int count);
      remaining = count;
    endfunction

    function bit busy_seen();
      foreach (busy_history[i]) if (busy_history[i]) return 1;
      return 0;
    endfunction

    // Decides whether an accept goes out on the coming edge
    function bit drive(longint cycle, bit ports_working);
      bit fire = 0;
      if (directed.size() > 0 && directed[0] <= cycle) begin
        void'(directed.pop_front());
        fire = 1;
      end else if (remaining > 0 && cycle >= next_cycle && ports_working && !hold) begin
        if (honour_busy && busy_seen()) held_cycles++;
        else fire = 1;
      end
      if (fire && cycle - last_cycle < min_gap) fire = 0;
      vif.l1a_valid = fire;
      vif.l1a_id = next_id;
      vif.l1a_bcid = (cycle / 2) % 3564;
      if (!fire) begin
        vif.l1a_id = $urandom;
        vif.l1a_bcid = $urandom;
      end
      return fire;
    endfunction

    function void fired(longint cycle);
      last_cycle = cycle;
      next_id++;
      accepts_sent++;
      if (remaining > 0) begin
        remaining--;
        next_cycle = cycle + gap();
      end
    endfunction

    function void sample_busy(bit busy);
      busy_history.push_back(busy);
      while (busy_history.size() > busy_latency) void'(busy_history.pop_front());
    endfunction
  endclass

  // Serializer: ready patterns
  localparam int ReadyAlways = 0;
  localparam int ReadyRandom = 1;
  localparam int ReadyStalls = 2;

  class gld_serializer;
    virtual gld_tb_if vif;
    int  uplink;
    int  mode = ReadyAlways;
    int  ready_percent = 70;
    int  stall_left;
    int  run_left;
    bit  hold;

    function new(virtual gld_tb_if vif, int uplink = 0);
      this.vif = vif;
      this.uplink = uplink;
    endfunction

    function void drive();
      bit ready;
      case (mode)
        ReadyRandom: ready = $urandom_range(99) < ready_percent;
        ReadyStalls: begin
          if (stall_left > 0) begin
            stall_left--;
            ready = 0;
            if (stall_left == 0) run_left = uniform(100, 1500);
          end else begin
            ready = 1;
            if (run_left > 0) run_left--;
            else stall_left = uniform(200, 2000);
          end
        end
        default: ready = 1;
      endcase
      vif.up_ready[uplink] = ready && !hold;
    endfunction
  endclass

  // APB4 master, one transfer at a time with no idle between
  class gld_apb;
    virtual gld_tb_if vif;
    typedef struct {
      bit write;
      int unsigned address;
      int unsigned data;
      int unsigned strobe;
      int id;
      int expect_error;
    } request_t;
    request_t queue[$];
    request_t current;
    int phase;
    int next_id;
    int done_id = -1;
    int unsigned read_data[int];
    bit error_seen[int];
    longint done_cycle[int];
    int check_reads = 1;
    longint early_from = -1;

    function new(virtual gld_tb_if vif);
      this.vif = vif;
    endfunction

    // A setup phase may go out on the last edge of reset, so that its access
    // phase meets the first working edge
    function void drive(bit ports_working, longint cycle);
      if (phase == 0 && queue.size() > 0 && (ports_working || (early_from >= 0 && cycle >= early_from))) begin
        current = queue.pop_front();
        phase = 1;
      end else if (phase == 1) begin
        phase = 2;
      end
      vif.psel = phase != 0;
      vif.penable = phase == 2;
      vif.pwrite = phase != 0 ? current.write : 1'b0;
      vif.paddr = phase != 0 ? current.address[11:0] : 12'h0;
      vif.pwdata = phase != 0 ? current.data : 32'h0;
      vif.pstrb = phase != 0 && current.write ? current.strobe[3:0] : 4'h0;
    endfunction

    function void sample(longint cycle);
      if (phase != 2) return;
      if (!vif.pready) begin
        tb_error($sformatf("cycle %0d: pready low in an APB access phase", cycle));
        return;
      end
      if (current.write) begin
        int expected = gm_apb_write(cycle, current.address, current.data, current.strobe, int'(vif.pslverr === 1'b1));
        if (expected != 2 && vif.pslverr !== expected[0])
          tb_error($sformatf("cycle %0d: APB write 0x%03h = 0x%08h strobe %b: pslverr %b, expected %0d",
                             cycle, current.address, current.data, current.strobe[3:0], vif.pslverr,
                             expected));
      end else begin
        int value, error;
        int exact = gm_apb_read(current.address, value, error);
        if (vif.pslverr !== error[0])
          tb_error($sformatf("cycle %0d: APB read 0x%03h: pslverr %b, expected %0d", cycle,
                             current.address, vif.pslverr, error));
        if (exact && check_reads && vif.prdata !== value)
          tb_error($sformatf("cycle %0d: APB read 0x%03h: 0x%08h, expected 0x%08h", cycle,
                             current.address, vif.prdata, value));
        read_data[current.id] = vif.prdata;
      end
      error_seen[current.id] = vif.pslverr;
      done_cycle[current.id] = cycle;
      done_id = current.id;
      phase = 0;
    endfunction

    function int post(bit write, int unsigned address, int unsigned data, int unsigned strobe);
      request_t r;
      r.write = write;
      r.address = address;
      r.data = data;
      r.strobe = strobe;
      r.id = next_id++;
      queue.push_back(r);
      return r.id;
    endfunction

    task wait_done(int id);
      while (!done_cycle.exists(id)) @(posedge vif.clk);
    endtask

    task write(int unsigned address, int unsigned data, int unsigned strobe = 'hF);
      int id = post(1, address, data, strobe);
      wait_done(id);
    endtask

    task read(int unsigned address, output int unsigned data);
      int id = post(0, address, 0, 0);
      wait_done(id);
      data = read_data[id];
    endtask
  endclass

  // Uplink monitor and scoreboard, one per uplink
  class gld_scoreboard;
    virtual gld_tb_if vif;
    int uplink;
    gld_chip chips[NumChips];
    int unsigned packet[$];
    int packet_length;
    longint packet_first_cycle;
    longint words_seen;
    longint events_seen;
    longint monitor_packets;
    longint monitor_words;
    longint status_packets;
    longint readback_packets[NumChips];
    bit last_valid, last_ready;
    int unsigned last_data;
    longint presented_cycle = -1;
    bit in_packet;
    int unsigned last_event_id;
    bit have_event;
    longint event_first_cycle[int unsigned];
    longint event_done_cycle[int unsigned];
    int unsigned event_ids[$];
    bit event_all_present[int unsigned];
    longint event_previous_done[int unsigned];
    longint previous_packet_done;
    bit [6:0] cover_flags[$];
    int cover_types[$];
    int unsigned expected[16384];
    longint transfer_cycles;
    longint corrupted_trailers;
    bit enabled = 1;
    bit trace_packets;
    // A disable written on edge w lets words pass on w and w + 1, and up_valid is low from w + 2
    longint disabled_from = -1;
    bit cut_done;
    longint cut_packets;
    longint cut_words;
    // Set once the monitoring class has moved, after which a readback may overtake one on the
    // other uplink
    static bit monitor_moved;
    // Edges with up_valid low between word 0 and the CRC word, and the packets that had one
    longint idle_edges;
    longint idle_packets;
    bit idle_in_packet;
    // For the wait between packets: whether a packet and an event finished since the last reset,
    // the event before each one, its deadline, and the latest trailer edge of the fragments it
    // carries (-1 when it carries none). Silent: a chip's fragment is not in it.
    bit packet_since_reset;
    bit event_since_reset;
    int unsigned previous_event;
    bit event_after_packet[int unsigned];
    bit event_after_event[int unsigned];
    int unsigned event_previous_id[int unsigned];
    longint event_deadline[int unsigned];
    longint event_trailer[int unsigned];
    bit event_silent[int unsigned];

    function new(virtual gld_tb_if vif, int uplink = 0);
      this.vif = vif;
      this.uplink = uplink;
    endfunction

    function void set_enabled(bit enable, longint cycle);
      if (enable == enabled) return;
      enabled = enable;
      if (!enable) begin
        disabled_from = cycle + 2;
        cut_done = 0;
      end
    endfunction

    // The packet under way when the disable acts is dropped whole by the block
    function void cut_packet(longint cycle);
      idle_in_packet = 0;
      if (packet.size() == 0) return;
      cut_packets++;
      cut_words += packet.size();
      if (trace_packets)
        $display("uplink %0d: packet type %0d cut after %0d words at %0d", uplink, packet[0][31:28], packet.size(),
                 cycle);
      if (packet[0][31:28] == 4'd1 && packet.size() >= 2) gm_event_cut(int'(packet[1]), uplink);
      packet.delete();
    endfunction

    function void sample(longint cycle, bit ports_working);
      bit valid = vif.up_valid[uplink] === 1'b1;
      bit ready = vif.up_ready[uplink] === 1'b1;
      int unsigned data = vif.up_data[uplink];
      if (!ports_working) begin
        if (valid && cycle > 0)
          tb_error($sformatf("cycle %0d: up_valid[%0d] high while in reset", cycle, uplink));
        last_valid = 0;
        return;
      end
      if (vif.up_valid[uplink] !== 1'b0 && vif.up_valid[uplink] !== 1'b1)
        tb_error($sformatf("cycle %0d: up_valid[%0d] is unknown", cycle, uplink));
      if (!enabled && cycle >= disabled_from) begin
        if (!cut_done) cut_packet(cycle);
        cut_done = 1;
        if (valid) tb_error($sformatf("cycle %0d: up_valid[%0d] high on a disabled uplink", cycle, uplink));
        last_valid = 0;
        return;
      end
      // A word offered and not taken holds
      if (last_valid && !last_ready) begin
        if (!valid) tb_error($sformatf("cycle %0d: up_valid[%0d] dropped without a transfer", cycle, uplink));
        else if (data !== last_data)
          tb_error($sformatf("cycle %0d: up_data[%0d] changed from 0x%08h to 0x%08h without a transfer", cycle,
                             uplink, last_data, data));
      end
      // No idle cycle inside a packet. A disable may cut one, which the block above handles.
      if (!valid && packet.size() > 0 && enabled) begin
        idle_edges++;
        if (!idle_in_packet) idle_packets++;
        idle_in_packet = 1;
        tb_error($sformatf("cycle %0d: up_valid[%0d] low inside a packet of type %0d after word %0d of %0d%s", cycle,
                           uplink, packet[0][31:28], packet.size() - 1, packet_length,
                           packet[0][31:28] == 4'd1 && packet.size() >= 2 ? $sformatf(" (L1 ID 0x%08h)", packet[1]) : ""));
      end
      if (valid && !(last_valid && !last_ready) && packet.size() == 0) presented_cycle = cycle;
      last_valid = valid;
      last_ready = ready;
      last_data = data;
      if (valid && ready) begin
        transfer_cycles++;
        word(data, cycle);
      end
    endfunction

    function void word(int unsigned data, longint cycle);
      words_seen++;
      if (packet.size() == 0) begin
        packet_first_cycle = presented_cycle;
        packet_length = data[15:0];
        if (data[27:16] != 0) tb_error($sformatf("cycle %0d: packet word 0 0x%08h has reserved bits set", cycle, data));
        if (!(data[31:28] inside {4'd1, 4'd2, 4'd3}))
          tb_error($sformatf("cycle %0d: packet word 0 0x%08h has an unknown type", cycle, data));
        if (data[31:28] == 4'd1 ? packet_length < 9 : packet_length < 5)
          tb_error($sformatf("cycle %0d: packet word 0 0x%08h is too short", cycle, data));
        if (packet_length < 5) packet_length = 5;
      end
      packet.push_back(data);
      type_words[packet[0][31:28]]++;
      if (packet.size() == packet_length) begin
        finish_packet(cycle);
        packet.delete();
        idle_in_packet = 0;
      end
    endfunction

    int unsigned words[16384];
    // Words taken per packet type, and the fields of every event and status packet
    longint type_words[16];
    int unsigned event_word2[int unsigned];
    // Corrupted-fragment bits of each event's first trailer word, bit c for chip c
    bit [3:0] event_corrupted[int unsigned];
    // Fragment header word of each chip in each event, chip c in bits 32c + 31 to 32c
    bit [NumChips*32-1:0] event_chip_headers[int unsigned];
    longint status_first_cycle[$];
    // Every packet in order: type, length and the edge of its last word
    int     log_type[$];
    int     log_length[$];
    longint log_first[$];
    longint log_done[$];
    int unsigned status_fields[$][4];

    function void finish_packet(longint cycle);
      int unsigned crc;
      int length = packet.size();
      if (length > 16384) length = 16384;
      foreach (packet[i]) if (i < length) words[i] = packet[i];
      if (words[length-2][15:0] != length)
        tb_error($sformatf("cycle %0d: packet trailer length %0d, packet has %0d words", cycle,
                           words[length-2][15:0], length));
      if (words[length-2][31:20] != 0 || (words[0][31:28] != 4'd1 && words[length-2][19:16] != 0))
        tb_error($sformatf("cycle %0d: first trailer word 0x%08h in a packet of type %0d", cycle, words[length-2],
                           words[0][31:28]));
      if (words[0][31:28] == 4'd1) corrupted_trailers += words[length-2][19:16] != 0;
      crc = gm_crc32_words(words, length - 1);
      if (words[length-1] != crc)
        tb_error($sformatf("cycle %0d: packet CRC 0x%08h, computed 0x%08h", cycle, words[length-1], crc));
      cover_types.push_back(words[0][31:28]);
      log_type.push_back(int'(words[0][31:28]));
      log_length.push_back(length);
      log_done.push_back(cycle);
      if (trace_packets)
        $display("uplink %0d: packet type %0d length %0d offered %0d last word %0d", uplink, words[0][31:28], length,
                 packet_first_cycle, cycle);
      if (words[0][31:28] == 4'd1) begin
        event_previous_done[words[1]] = previous_packet_done;
        event_after_packet[words[1]] = packet_since_reset;
      end
      previous_packet_done = cycle;
      packet_since_reset = 1;
      log_first.push_back(packet_first_cycle);
      if (words[0][31:28] != 4'd1) void'(gm_monitor_start(uplink, packet_first_cycle));
      case (words[0][31:28])
        4'd1: check_event(length, cycle);
        4'd2: check_readback(length, cycle);
        4'd3: check_status(length, cycle);
        default: ;
      endcase
    endfunction

    function void check_event(int length, longint cycle);
      int expected_length;
      int errors_before = error_count;
      expected_length = gm_expect_event(words, length, expected, cycle, uplink);
      event_timing(words[1], cycle);
      events_seen++;
      event_ids.push_back(words[1]);
      event_first_cycle[words[1]] = packet_first_cycle;
      event_done_cycle[words[1]] = cycle;
      event_all_present[words[1]] = words[2][12] && words[2][17] && words[2][22] && words[2][27];
      event_word2[words[1]] = words[2];
      event_corrupted[words[1]] = words[length-2][19:16];
      begin
        bit [NumChips*32-1:0] headers = '0;
        int position = 3;
        for (int c = 0; c < NumChips && position < length - 2; c++) begin
          headers[32*c+:32] = words[position];
          position += 1 + words[position][12:0];
        end
        event_chip_headers[words[1]] = headers;
      end
      for (int c = 0; c < NumChips; c++) cover_flags.push_back({c[1:0], words[2][12+5*c+:5]});
      if (expected_length == 0) begin
        tb_error($sformatf("cycle %0d: event 0x%08h not predicted", cycle, words[1]));
        return;
      end
      if (have_event && int'(words[1] - last_event_id) <= 0)
        tb_error($sformatf("cycle %0d: event 0x%08h after 0x%08h on uplink %0d, out of L1 ID order", cycle, words[1],
                           last_event_id, uplink));
      last_event_id = words[1];
      have_event = 1;
      for (int i = 0; i < (length > expected_length ? length : expected_length); i++) begin
        if (i >= length || i >= expected_length || words[i] != expected[i]) begin
          tb_error($sformatf("cycle %0d: event 0x%08h word %0d is %s, expected %s", cycle, words[1], i,
                             i < length ? $sformatf("0x%08h", words[i]) : "absent",
                             i < expected_length ? $sformatf("0x%08h", expected[i]) : "absent"));
        end
      end
      if (error_count != errors_before && errors_before < error_print_limit) begin
        $write("  seen:    ");
        for (int i = 0; i < length; i++) $write(" 0x%08h", words[i]);
        $display("");
        $write("  expected:");
        for (int i = 0; i < expected_length; i++) $write(" 0x%08h", expected[i]);
        $display("");
      end
    endfunction

    // Deadline and trailers of the event that the model has just taken. A carried fragment whose
    // trailer has not arrived yet counts from this edge, which lies after the event's word 0.
    function void event_timing(int unsigned id, longint cycle);
      longint trailer = -1;
      bit silent = 0;
      for (int c = 0; c < NumChips; c++) begin
        int handle = gm_event_fragment(c);
        longint trailer_edge = -2;
        if (handle < 0) begin
          silent = 1;
          continue;
        end
        for (int i = chips[c].built.size() - 1; i >= 0; i--) begin
          if (chips[c].built[i].handle == handle) begin
            trailer_edge = chips[c].built[i].trailer_cycle < 0 ? cycle : chips[c].built[i].trailer_cycle;
            break;
          end
        end
        if (trailer_edge == -2) begin
          tb_error($sformatf("self-check: chip %0d fragment %0d of event 0x%08h was never built", c, handle, id));
          trailer_edge = cycle;
        end
        if (trailer_edge > trailer) trailer = trailer_edge;
      end
      event_deadline[id] = gm_event_deadline();
      event_trailer[id] = trailer;
      event_silent[id] = silent;
      event_after_event[id] = event_since_reset;
      event_previous_id[id] = previous_event;
      event_since_reset = 1;
      previous_event = id;
    endfunction

    function void check_readback(int length, longint cycle);
      int chip = words[1][17:16];
      monitor_packets++;
      monitor_words += length;
      readback_packets[chip]++;
      if (length != 5) begin
        tb_error($sformatf("cycle %0d: readback packet of %0d words", cycle, length));
        return;
      end
      if (words[1][31:18] != 0) tb_error($sformatf("cycle %0d: readback word 1 0x%08h", cycle, words[1]));
      // Readbacks come in order on each uplink, and a full queue may have dropped some. An
      // older one passed here can still come on the other uplink after a move of the class.
      begin
        int found = -1;
        foreach (chips[chip].readback_sent[i]) begin
          if (chips[chip].readback_sent[i].address == words[1][15:0] && chips[chip].readback_sent[i].data == words[2] &&
              !chips[chip].readback_sent[i].passed[uplink]) begin
            found = i;
            break;
          end
        end
        if (found < 0) begin
          tb_error($sformatf("cycle %0d: readback chip %0d address 0x%04h data 0x%08h on uplink %0d was never sent or came twice",
                             cycle, chip, words[1][15:0], words[2], uplink));
          return;
        end
        for (int i = 0; i < found; i++) chips[chip].readback_sent[i].passed[uplink] = 1'b1;
        chips[chip].readback_sent.delete(found);
        while (chips[chip].readback_sent.size() > 0 &&
               (chips[chip].readback_sent[0].passed == 2'b11 ||
                (chips[chip].readback_sent[0].passed != 0 && !monitor_moved))) begin
          void'(chips[chip].readback_sent.pop_front());
          readback_dropped[chip]++;
        end
      end
    endfunction

    int readback_dropped[NumChips];
    // Event count of the last status packet with one uplink
    static int unsigned last_status_events[NumUplinks];

    function void check_status(int length, longint cycle);
      monitor_packets++;
      monitor_words += length;
      status_packets++;
      if (length != StatusLength) begin
        tb_error($sformatf("cycle %0d: status packet of %0d words on uplink %0d", cycle, length, uplink));
        return;
      end
      if (UplinksBuilt == 1) begin
        if (words[3] > events_seen || words[3] < last_status_events[0])
          tb_error($sformatf("cycle %0d: status packet says %0d events sent, %0d seen", cycle, words[3],
                             events_seen));
        last_status_events[0] = words[3];
      end else begin
        int unsigned counts[NumUplinks] = '{words[3], words[4]};
        void'(gm_status_events(NumUplinks, counts, cycle));
      end
      status_first_cycle.push_back(packet_first_cycle);
      status_fields.push_back('{words[1], words[2], words[3], UplinksBuilt > 1 ? words[4] : 0});
      if (words[2][9:0] > 512) tb_error($sformatf("cycle %0d: status used pages %0d", cycle, words[2][9:0]));
      if (words[2][22:16] > 64) tb_error($sformatf("cycle %0d: status open entries %0d", cycle, words[2][22:16]));
    endfunction

    // Drop a packet cut by a reset
    function void reset();
      packet.delete();
      idle_in_packet = 0;
      packet_since_reset = 0;
      event_since_reset = 0;
      last_valid = 0;
      have_event = 0;
      enabled = 1;
      disabled_from = -1;
    endfunction
  endclass

endpackage
