// Chip encoder, stream generator and reference models of the receive path testbenches
package gld_rx_tb_pkg;

  import gld_pkg::*;

  import "DPI-C" function int gld_zlib_available();
  import "DPI-C" function int unsigned gld_zlib_crc32(
    input int unsigned crc,
    input longint unsigned data,
    input int count
  );

  localparam logic [7:0] TypeIdle = 8'h1E;
  localparam logic [7:0] TypeHeader = 8'h78;
  localparam logic [7:0] TypeTrailer = 8'hB4;
  localparam logic [7:0] TypeReadback = 8'hD2;

  // Bitwise zlib CRC-32, continuing from a finished CRC as zlib's crc32() does
  function automatic logic [31:0] ref_crc32(logic [31:0] crc, logic [63:0] data, int count);
    logic [31:0] state = ~crc;
    for (int index = 0; index < 8 * count; index++) begin
      state = (state[0] ^ data[index]) ? (state >> 1) ^ 32'hEDB88320 : state >> 1;
    end
    return ~state;
  endfunction

  // Both CRCs against the check value of "123456789", and against each other
  function automatic int check_crc_references();
    logic [63:0] first = 64'h3837363534333231;
    logic [63:0] last = 64'h39;
    logic [31:0] reference;
    logic [31:0] zlib;
    int failures = 0;
    reference = ref_crc32(ref_crc32(32'h0, first, 8), last, 1);
    if (reference != 32'hCBF43926) begin
      $error("reference CRC of 123456789 is %h", reference);
      failures++;
    end
    if (gld_zlib_available() == 0) begin
      $error("zlib could not be loaded for the CRC check");
      return failures + 1;
    end
    zlib = gld_zlib_crc32(gld_zlib_crc32(32'h0, first, 8), last, 1);
    if (zlib != 32'hCBF43926) begin
      $error("zlib CRC of 123456789 is %h", zlib);
      failures++;
    end
    for (int trial = 0; trial < 200; trial++) begin
      logic [63:0] data = {$urandom(), $urandom()};
      int count = 1 + trial % 8;
      if (ref_crc32(reference, data, count) != gld_zlib_crc32(reference, data, count)) begin
        $error("reference and zlib CRC differ on %h", data);
        failures++;
      end
      reference = ref_crc32(reference, data, count);
    end
    return failures;
  endfunction

  function automatic int record_bits(logic [7:0] hit_map);
    return 23 + 4 * $countones(hit_map);
  endfunction

  // One block on the link, or a marker for a chip reset
  typedef struct {
    bit reset_marker;
    bit control;
    bit bad_sync;
    bit [63:0] payload;
  } tx_block_t;

  // Scrambler and 64b/66b framing of the chip
  class gld_chip_encoder;
    bit [57:0] history;

    function new();
      history = '1;
    endfunction

    // Bits in link order, sync header first
    function void encode(tx_block_t block, ref bit bits[$]);
      bit [1:0] sync;
      if (block.bad_sync) begin
        sync = ($urandom_range(1) == 1) ? 2'b00 : 2'b11;
      end else begin
        sync = block.control ? 2'b01 : 2'b10;
      end
      bits.push_back(sync[0]);
      bits.push_back(sync[1]);
      for (int index = 0; index < 64; index++) begin
        bit scrambled = block.payload[index] ^ history[38] ^ history[57];
        history = {history[56:0], scrambled};
        bits.push_back(scrambled);
      end
    endfunction
  endclass

  // What the front end must show for one block
  typedef struct {
    int edge_no;
    longint start_bit;
    bit deliver;
    bit control;
    bit [63:0] payload;
    bit bit_error;
    bit lock_lost;
    bit lock_gained;
  } fe_event_t;

  // Front end, bit by bit as the specification describes it
  class gld_frontend_model;
    bit [65:0] current;
    int count;
    bit drop_next;
    bit locked;
    int good;
    int window;
    int bad;
    bit [57:0] history;
    longint bit_index;
    longint block_start;
    fe_event_t events[$];
    fe_event_t parser_events[$];
    int locks;
    int losses;
    int slips;
    int bit_errors;

    function new();
      reset();
    endfunction

    function void reset();
      count = 0;
      drop_next = 0;
      locked = 0;
      good = 0;
      window = 0;
      bad = 0;
      history = '0;
    endfunction

    function void push_bit(bit value, int edge_no);
      if (drop_next) begin
        drop_next = 0;
        bit_index++;
        return;
      end
      if (count == 0) block_start = bit_index;
      current[count] = value;
      count++;
      bit_index++;
      if (count == 66) begin
        count = 0;
        process(edge_no);
      end
    endfunction

    function void process(int edge_no);
      fe_event_t event_out = '{default: 0};
      bit header_ok = current[0] != current[1];
      for (int index = 0; index < 64; index++) begin
        bit scrambled = current[2+index];
        event_out.payload[index] = scrambled ^ history[38] ^ history[57];
        history = {history[56:0], scrambled};
      end
      event_out.edge_no   = edge_no;
      event_out.start_bit = block_start;
      if (!locked) begin
        if (!header_ok) begin
          good = 0;
          drop_next = 1;
          slips++;
        end else begin
          good++;
          if (good == 32) begin
            locked = 1;
            good = 0;
            window = 0;
            bad = 0;
            event_out.lock_gained = 1;
            locks++;
          end
        end
        event_out.payload = '0;
      end else begin
        if (!header_ok) begin
          event_out.bit_error = 1;
          event_out.payload   = '0;
          bad++;
          bit_errors++;
        end else begin
          event_out.deliver = 1;
          event_out.control = (current[1:0] == 2'b01);
        end
        if (bad == 16) begin
          event_out.lock_lost = 1;
          locked = 0;
          good = 0;
          losses++;
        end else begin
          window++;
          if (window == 64) begin
            window = 0;
            bad = 0;
          end
        end
      end
      if (event_out.deliver || event_out.bit_error || event_out.lock_lost
          || event_out.lock_gained) begin
        events.push_back(event_out);
        parser_events.push_back(event_out);
      end
    endfunction
  endclass

  // Compares the front end outputs with the model, in order and within the latency bound
  class gld_frontend_checker;
    gld_frontend_model model;
    bit previous_locked;
    int errors;
    int max_latency;
    int min_latency;
    int delivered;

    function new(gld_frontend_model model);
      this.model  = model;
      min_latency = 1000;
    endfunction

    // Outputs as registered on edge edge_no
    function void observe(int edge_no, bit block_valid, gld_block_t block,
                          gld_link_status_t status);
      bit rose = status.locked && !previous_locked;
      bit fell = !status.locked && previous_locked;
      previous_locked = status.locked;
      if (block_valid || status.bit_error || status.lock_lost || rose || fell) begin
        if (model.events.size() == 0) begin
          $error("front end: output on edge %0d with nothing expected", edge_no);
          errors++;
        end else begin
          fe_event_t expected = model.events.pop_front();
          int latency = edge_no - expected.edge_no;
          if (expected.deliver != block_valid || expected.bit_error != status.bit_error
              || expected.lock_lost != status.lock_lost || expected.lock_lost != fell
              || expected.lock_gained != rose
              || (block_valid && (expected.control != block.control
              || expected.payload != block.payload))) begin
            $error({"front end: edge %0d block_valid %0b control %0b payload %h bit_error %0b ",
                    "lock_lost %0b locked %0b, expected deliver %0b control %0b payload %h ",
                    "bit_error %0b lock_lost %0b lock_gained %0b"}, edge_no, block_valid,
                     block.control, block.payload, status.bit_error, status.lock_lost,
                     status.locked, expected.deliver, expected.control, expected.payload,
                     expected.bit_error, expected.lock_lost, expected.lock_gained);
            errors++;
          end
          if (latency < 1 || latency > 3) begin
            $error("front end: latency %0d cycles on edge %0d", latency, edge_no);
            errors++;
          end
          if (latency > max_latency) max_latency = latency;
          if (latency < min_latency) min_latency = latency;
          if (block_valid) delivered++;
        end
      end
      if (model.events.size() != 0 && model.events[0].edge_no + 3 < edge_no) begin
        $error("front end: no output for the block completed on edge %0d", model.events[0].edge_no);
        errors++;
        void'(model.events.pop_front());
      end
    endfunction

    // Called once the outputs of the edge before reset_edge are observed. Outputs for blocks
    // completed in the last three cycles may be cut off by the reset.
    function void chip_reset(int reset_edge);
      while (model.events.size() != 0) begin
        if (model.events[0].edge_no + 3 < reset_edge) begin
          $error("front end: block of edge %0d missing at chip reset", model.events[0].edge_no);
          errors++;
        end
        void'(model.events.pop_front());
      end
      model.parser_events.delete();
      model.reset();
      previous_locked = 0;
    endfunction
  endclass

  // Parser reference: framing, CRC, records and counters from the delivered blocks
  class gld_parser_model;
    typedef enum {
      FrameIdle,
      FrameOpen,
      FrameDiscard
    } frame_e;

    frame_e state;
    bit [7:0] tag;
    bit [31:0] crc;
    int received;
    int lost_received;
    bit carry[$];
    gld_token_t tokens[$];
    gld_bind_req_t binds[$];
    gld_readback_t readbacks[$];
    longint count_bit_error;
    longint count_crc_error;
    longint count_region_received;
    longint count_regions_truncated;
    longint count_regions_dropped;
    longint count_fragment_truncated;
    longint count_fragment_lost;
    longint count_data_outside;
    int hits[string];

    function new();
      state = FrameIdle;
    endfunction

    function void hit(string name);
      if (hits.exists(name)) hits[name]++;
      else hits[name] = 1;
    endfunction

    function void close_truncated();
      gld_token_t token = '0;
      token.kind = TokenTrailer;
      token.truncated = 1;
      tokens.push_back(token);
      count_fragment_truncated++;
      carry.delete();
    endfunction

    function void emit_record(bit bits[$]);
      gld_token_t token = '0;
      int position = 23;
      token.kind = TokenRecord;
      for (int index = 0; index < 15; index++) token.region.address[index] = bits[index];
      for (int index = 0; index < 8; index++) token.region.hit_map[index] = bits[15+index];
      for (int pixel = 0; pixel < 8; pixel++) begin
        if (token.region.hit_map[pixel]) begin
          for (int index = 0; index < 4; index++) begin
            token.region.tot[4*pixel+index] = bits[position+index];
          end
          position += 4;
        end
      end
      if (position != bits.size()) $fatal(1, "parser model: record of %0d bits", bits.size());
      if (bits.size() == 27) hit("record_27_bits");
      if (bits.size() == 55) hit("record_55_bits");
      tokens.push_back(token);
      received++;
      count_region_received++;
    endfunction

    function void unpack(bit [63:0] payload);
      int position = 0;
      bit bits[$];
      if (carry.size() != 0) begin
        int need = record_bits(
            {carry[22], carry[21], carry[20], carry[19], carry[18], carry[17], carry[16], carry[15]}
        ) - carry.size();
        for (int index = 0; index < need; index++) carry.push_back(payload[index]);
        emit_record(carry);
        carry.delete();
        position = need;
        hit("record_across_blocks");
      end
      forever begin
        logic [7:0] hit_map;
        int length;
        if (64 - position < 23) begin
          if (position != 64) hit("padding_short_tail");
          break;
        end
        hit_map = payload[position+15+:8];
        if (hit_map == 0) begin
          hit("padding_zero_hit_map");
          break;
        end
        length = record_bits(hit_map);
        if (position + length <= 64) begin
          bits.delete();
          for (int index = 0; index < length; index++) bits.push_back(payload[position+index]);
          emit_record(bits);
          position += length;
        end else begin
          for (int index = position; index < 64; index++) carry.push_back(payload[index]);
          break;
        end
      end
    endfunction

    function void block(bit control, bit [63:0] payload);
      logic [7:0] block_type = payload[7:0];
      if (!control) begin
        if (state == FrameOpen) begin
          crc = ref_crc32(crc, payload, 8);
          unpack(payload);
        end else if (state == FrameIdle) begin
          count_data_outside++;
          hit("data_outside");
        end else begin
          hit("data_discarded");
        end
        return;
      end
      case (block_type)
        TypeIdle: ;
        TypeHeader: begin
          gld_token_t token = '0;
          gld_bind_req_t request;
          if (state == FrameOpen) begin
            close_truncated();
            hit("header_inside_fragment");
          end else if (state == FrameDiscard) begin
            count_fragment_lost++;
            hit("discard_ended_by_header");
          end
          state = FrameOpen;
          tag = payload[15:8];
          crc = ref_crc32(32'h0, payload, 8);
          received = 0;
          carry.delete();
          token.kind = TokenHeader;
          token.tag  = payload[15:8];
          token.bcid = payload[27:16];
          tokens.push_back(token);
          request = '0;
          request.tag = payload[15:8];
          request.bcid = payload[27:16];
          binds.push_back(request);
        end
        TypeTrailer: begin
          int count = payload[23:8];
          if (state == FrameOpen) begin
            gld_token_t token = '0;
            bit crc_bad = (payload[63:32] != crc);
            bit tag_bad = (payload[31:24] != tag);
            bit count_bad = (count != received);
            bit incomplete = (carry.size() != 0);
            token.kind = TokenTrailer;
            token.crc_error = crc_bad || tag_bad || count_bad || incomplete;
            if (crc_bad) hit("crc_mismatch");
            if (tag_bad && !crc_bad) hit("trailer_tag_mismatch");
            if (count_bad) hit("region_count_mismatch");
            if (incomplete) hit("incomplete_record");
            if (!token.crc_error) hit("fragment_good");
            if (token.crc_error) count_crc_error++;
            tokens.push_back(token);
            carry.delete();
          end else if (state == FrameDiscard) begin
            if (payload[31:24] == tag) begin
              hit("discard_ended_by_own_trailer");
              if (count > lost_received) count_regions_truncated += count - lost_received;
            end else begin
              hit("discard_ended_by_other_trailer");
              count_fragment_lost++;
              count_regions_dropped += count;
            end
          end else begin
            count_data_outside++;
            hit("trailer_outside");
          end
          state = FrameIdle;
        end
        TypeReadback: begin
          gld_readback_t readback;
          readback.address = payload[23:8];
          readback.data = payload[63:32];
          readbacks.push_back(readback);
          if (state == FrameOpen) hit("readback_inside_fragment");
        end
        default: begin
          count_bit_error++;
          hit("unknown_control_type");
        end
      endcase
    endfunction

    function void lock_lost();
      if (state == FrameOpen) begin
        close_truncated();
        lost_received = received;
        state = FrameDiscard;
        hit("lock_loss_inside_fragment");
      end
    endfunction

    function void chip_reset();
      if (state == FrameOpen) begin
        close_truncated();
        hit("chip_reset_inside_fragment");
      end
      state = FrameIdle;
    endfunction
  endclass

  // Fragments and framing faults of one chip, as a queue of blocks
  class gld_chip_stream;
    tx_block_t blocks[$];
    int unsigned tag;
    int unsigned bcid;
    int min_hits;
    int max_hits;
    int idle_percent;

    function new();
      tag = $urandom_range(255);
      bcid = $urandom_range(4095);
      min_hits = 1;
      max_hits = 8;
      idle_percent = 30;
    endfunction

    function void push(bit control, bit [63:0] payload, bit bad_sync = 0);
      tx_block_t block;
      block.reset_marker = 0;
      block.control = control;
      block.bad_sync = bad_sync;
      block.payload = payload;
      blocks.push_back(block);
    endfunction

    function void idles(int count);
      repeat (count) push(1, {56'h0, TypeIdle});
    endfunction

    function void readback();
      push(1, {$urandom(), 8'h0, 8'($urandom()), 8'($urandom()), TypeReadback});
    endfunction

    function void unknown();
      logic [7:0] block_type;
      do
      block_type = 8'($urandom());
      while (block_type inside {TypeIdle, TypeHeader, TypeTrailer, TypeReadback});
      push(1, {$urandom(), $urandom()} & ~64'hFF | 64'(block_type));
    endfunction

    function void chip_reset();
      tx_block_t block = '{default: 0};
      block.reset_marker = 1;
      blocks.push_back(block);
    endfunction

    // Stray blocks that may stand inside a fragment
    function void extras();
      if ($urandom_range(99) < idle_percent) idles($urandom_range(1, 2));
      if ($urandom_range(99) < 4) readback();
      if ($urandom_range(99) < 2) unknown();
    endfunction

    function void random_record(ref bit bits[$]);
      int hits = $urandom_range(min_hits, max_hits);
      logic [7:0] hit_map = '0;
      logic [14:0] address = 15'($urandom());
      while ($countones(hit_map) < hits) hit_map[$urandom_range(7)] = 1;
      bits.delete();
      for (int index = 0; index < 15; index++) bits.push_back(address[index]);
      for (int index = 0; index < 8; index++) bits.push_back(hit_map[index]);
      for (int index = 0; index < 4 * hits; index++) bits.push_back($urandom_range(1));
    endfunction

    // One fragment. The options plant faults: a corrupt CRC field, a wrong region count, a
    // last record cut off by the end of the data, a flipped data bit, a missing trailer, a
    // lock loss (16 bad sync headers) after data block lose_after followed by tail_blocks
    // more data blocks, and a single bad sync header on one data block.
    function void fragment(int records, bit corrupt_crc = 0, int count_delta = 0, bit cut_last = 0,
                           bit flip_data = 0, bit no_trailer = 0, int lose_after = -1,
                           int tail_blocks = 0, bit bad_sync_data = 0, bit wrong_tag = 0);
      bit [63:0] header;
      bit [63:0] data[$];
      bit current[$];
      bit record[$];
      int sent = 0;
      bit cut = 0;
      bit [31:0] crc;
      bit [63:0] trailer;

      tag = (tag + 1) % 256;
      bcid = (bcid + $urandom_range(1, 40)) % 4096;
      header = {32'h0, 4'h0, 12'(bcid), 8'(tag), TypeHeader};

      // Pack the records with both padding rules
      for (int index = 0; index < records && !cut; index++) begin
        random_record(record);
        if (64 - current.size() < 23) begin
          bit junk = ($urandom_range(3) == 0);
          while (current.size() < 64) current.push_back(junk ? $urandom_range(1) : 0);
        end else if (current.size() != 0 && $urandom_range(9) == 0) begin
          for (int bit_index = 0; bit_index < 15; bit_index++) current.push_back($urandom_range(1));
          for (int bit_index = 0; bit_index < 8; bit_index++) current.push_back(0);
          while (current.size() < 64) current.push_back($urandom_range(1));
        end
        if (current.size() == 64) begin
          data.push_back(pack(current));
          current.delete();
        end
        foreach (record[bit_index]) begin
          current.push_back(record[bit_index]);
          if (current.size() == 64) begin
            data.push_back(pack(current));
            current.delete();
            if (cut_last && index == records - 1 && bit_index != record.size() - 1) begin
              cut = 1;
              break;
            end
          end
        end
        if (!cut) sent++;
      end
      if (current.size() != 0) begin
        while (current.size() < 64) current.push_back(0);
        data.push_back(pack(current));
      end
      if ($urandom_range(19) == 0) data.push_back('0);

      crc = gld_zlib_crc32(32'h0, header, 8);
      foreach (data[index]) crc = gld_zlib_crc32(crc, data[index], 8);
      if (corrupt_crc) crc[$urandom_range(31)] ^= 1'b1;
      trailer = {crc, 8'(wrong_tag ? tag + 1 : tag), 16'(sent + count_delta), TypeTrailer};
      if (flip_data && data.size() != 0) begin
        data[$urandom_range(data.size()-1)][$urandom_range(63)] ^= 1'b1;
      end

      push(1, header);
      extras();
      foreach (data[index]) begin
        bit bad = bad_sync_data && index == data.size() / 2;
        push(0, data[index], bad);
        extras();
        if (index == lose_after) begin
          lose_lock();
          for (int extra = 0; extra < tail_blocks; extra++) push(0, '0);
        end
      end
      if (lose_after >= data.size()) begin
        lose_lock();
        for (int extra = 0; extra < tail_blocks; extra++) push(0, '0);
      end
      if (!no_trailer) push(1, trailer);
    endfunction

    // Sixteen bad sync headers in a row
    function void lose_lock();
      repeat (16) push(1, {56'h0, TypeIdle}, 1);
    endfunction

    function bit [63:0] pack(bit bits[$]);
      bit [63:0] value;
      foreach (bits[index]) value[index] = bits[index];
      return value;
    endfunction
  endclass

endpackage
