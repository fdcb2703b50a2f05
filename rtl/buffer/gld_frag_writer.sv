// Fragment writer, one per chip
//
// We pack the chip's kept records into buffer words and chain the pages they fill. A record is
// kept when the share credit, a spare page (if it needs one) and the descriptor's size limit
// allow it, and the done request goes up once the last word and link entry are written. The
// quota was already decided when the spare was granted, and the credit takes a kept record's
// cost on the next cycle, so the record decision only reaches registers of this writer. A chip
// reset keeps the fragment open and cuts its records, because the parser still sends the
// trailer. Control state is held in protected registers.
module gld_frag_writer
  import gld_pkg::*;
  import gld_buf_pkg::*;
#(
    parameter type token_t = gld_token_t,
    parameter type desc_t = gld_desc_t,
    parameter type cfg_t = gld_cfg_t,
    parameter int unsigned Chip = 0
) (
    input logic clk,
    input logic rst_n,
    input cfg_t cfg_now,
    input logic chip_reset,

    // Tokens from the filter
    input  logic   token_valid,
    output logic   token_ready,
    input  token_t token,

    // Event table
    output logic              writer_active,
    output logic [EntryW-1:0] writer_entry,
    input  logic              writer_truncate,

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

    // Buffer SRAM
    output logic           buf_write_valid,
    output logic           buf_write_urgent,
    input  logic           buf_write_ready,
    output gld_buf_write_t buf_write,

    // Done request
    output logic               done_request_valid,
    input  logic               done_request_ready,
    output logic  [EntryW-1:0] done_request_entry,
    output desc_t              done_request_desc,

    // Counter increments
    output logic region_truncated,
    output logic fragment_truncated,

    // Upset report
    output logic tmr_mismatch
);

  localparam int unsigned WriteQueueDepth = 2;
  localparam int unsigned QueueCountW = $clog2(WriteQueueDepth + 1);
  localparam int unsigned TotsW = HitMapW * TotW;
  localparam int unsigned ShiftW = BufWordW + RecordMaxW;
  localparam logic [FragRegionsW-1:0] MaxRegions = '1;
  localparam logic [ChipW-1:0] ChipIndex = ChipW'(Chip);
  localparam logic [CreditW-1:0] CreditTop = {1'b0, {(CreditW - 1) {1'b1}}};

  typedef enum logic [1:0] {
    WriterIdle  = 2'd0,
    WriterOpen  = 2'd1,
    WriterClose = 2'd2
  } gld_writer_state_e;

  // Protected groups
  typedef struct packed {
    gld_writer_state_e state;
    logic truncate_armed;
    logic frag_cut;
    logic count_pending;
    logic flush_due;
    logic final_link_due;
  } writer_fsm_t;

  typedef struct packed {
    logic chain_valid;
    logic [PageW-1:0] head_page;
    logic [PageW-1:0] current_page;
    logic [PageRoomW-1:0] page_room;
  } chain_t;

  typedef struct packed {
    logic [FragBitsW-1:0] frag_bits;
    logic [FragRegionsW-1:0] frag_regions;
  } length_t;

  typedef struct packed {
    logic header_pending;
    logic [EntryW-1:0] pending_entry;
  } queued_t;

  typedef struct packed {
    logic spare_valid;
    logic [PageW-1:0] spare_page;
  } spare_t;

  // The refill is the last balance plus one cycle's rate, before the clamp at the depth and before
  // the spend of the record kept last cycle. The excess is the refill minus the depth.
  typedef struct packed {
    logic [CreditW-1:0] credit_limit;
    logic [CreditW-1:0] credit_rate;
    logic credit_stale;
    logic [CreditW-1:0] credit_refill;
    logic [CreditW-1:0] credit_excess;
  } credit_t;

  typedef struct packed {
    logic link_pending;
    gld_link_write_t link_pending_write;
  } link_t;

  typedef struct packed {
    logic pack_valid;
    logic pack_flush;
    logic [WordBitW-1:0] pack_offset;
    logic pack_word_done;
    logic [BufAddrW-1:0] pack_address;
  } pack_t;

  // The balance resets above any depth
  localparam credit_t CreditReset = '{
      credit_limit: '0,
      credit_rate: '0,
      credit_stale: 1'b1,
      credit_refill: CreditTop,
      credit_excess: CreditTop
  };

  // Record length from its hit count
  localparam int unsigned HitCountW = $clog2(HitMapW + 1);
  localparam int unsigned BaseLen = RegionAddrW + HitMapW;
  localparam int unsigned TotShift = $clog2(TotW);

  // Units of the descriptor's size limit
  localparam int unsigned SizeLowW = RecordLenW + 1;
  localparam logic [FragBitsW-1:0] SizeNear = MaxFragBits - FragBitsW'({RecordLenW{1'b1}});

  // Most hits that a record may carry to fit in so many units, negative if none fits. The
  // decisions compare hit counts against these, which are ready from registers well before the
  // count, so no adder stands between the token and the decision.
  function automatic logic signed [HitCountW:0] hits_within(input logic [RecordLenW-1:0] units);
    if (units < RecordLenW'(BaseLen)) begin
      return '1;
    end
    return (HitCountW + 1)'((units - RecordLenW'(BaseLen)) >> TotShift);
  endfunction

  // Record-length units, saturated
  function automatic logic [RecordLenW-1:0] length_units(input logic [CreditW-1:0] value);
    return (value >= CreditW'({RecordLenW{1'b1}})) ? '1 : value[RecordLenW-1:0];
  endfunction

  // Units of refill left after the pending spend, saturated. Past 2^SizeLowW units the spend
  // cannot bring it below the saturation, so only the low bits are subtracted.
  function automatic logic [RecordLenW-1:0] units_after_spend(
      input logic [CreditW-CreditFracW-1:0] units, input logic [RecordLenW-1:0] spent);
    logic [SizeLowW:0] low;
    if (units[CreditW-CreditFracW-1:SizeLowW] != '0) begin
      return '1;
    end
    low = {1'b0, units[SizeLowW-1:0]} - {2'b0, spent};
    if (low[SizeLowW]) begin
      return '0;
    end
    return (low[SizeLowW-1:0] >= SizeLowW'({RecordLenW{1'b1}})) ? '1 : low[RecordLenW-1:0];
  endfunction

  // Credit steps are carry selected: the rate and the spend reach only the low bits, and the high
  // bits move by at most one
  localparam int unsigned StepLowW = CreditRateW + 1;
  localparam int unsigned StepHighW = CreditW - StepLowW;

  // Low bits plus the rate less the spend, with the borrow and carry on top
  function automatic logic [StepLowW+1:0] step_low(input logic [StepLowW-1:0] low,
                                                   input logic [CreditRateW-1:0] rate,
                                                   input logic [RecordLenW-1:0] spent);
    return {2'b0, low} + (StepLowW + 2)'(rate) - ((StepLowW + 2)'(spent) << CreditFracW);
  endfunction

  // Fragment state
  writer_fsm_t fsm;
  writer_fsm_t fsm_next;
  chain_t chain;
  chain_t chain_next;
  length_t length;
  length_t length_next;
  queued_t queued;
  queued_t queued_next;
  logic [EntryW-1:0] frag_entry_next;
  gld_writer_state_e state;
  logic [EntryW-1:0] frag_entry;
  logic truncate_armed;
  logic chain_valid;
  logic [PageW-1:0] head_page;
  logic [PageW-1:0] current_page;
  logic [PageRoomW-1:0] page_room;
  logic [FragBitsW-1:0] frag_bits;
  logic [FragRegionsW-1:0] frag_regions;
  logic frag_cut;
  logic count_pending;
  logic header_pending;
  logic [EntryW-1:0] pending_entry;
  logic flush_due;
  logic final_link_due;
  desc_t close_desc;
  desc_t close_desc_next;
  desc_t desc_at_close;

  // Spare page
  spare_t spare;
  spare_t spare_next;
  logic spare_valid;
  logic [PageW-1:0] spare_page;

  // Share credit in sixteenths of a bit
  credit_t credit;
  credit_t credit_next;
  logic [CreditW-1:0] credit_refill;
  logic [CreditW-1:0] credit_excess;
  logic [CreditW-1:0] credit_limit;
  logic [CreditW-1:0] credit_rate;
  logic credit_stale;
  logic [CreditW-1:0] credit_limit_next;
  logic [CreditW-1:0] credit_rate_next;
  logic credit_config_change;
  logic [RecordLenW-1:0] spend;
  logic [RecordLenW-1:0] spend_next;
  logic [CreditW-1:0] spend_cost;
  logic [RecordLenW-1:0] limit_units;
  logic [RecordLenW-1:0] refill_units;
  logic [RecordLenW-1:0] excess_units;
  logic credit_clamp;
  logic [CreditW-1:0] credit_balance;
  // Kept apart so that synthesis does not fold the selects below back into the carry chains
  logic [CreditW-1:0] credit_full_refill;
  logic [StepLowW-1:0] limit_low_step;
  (* keep *) logic [StepHighW:0] limit_high_up;
  logic [CreditW-1:0] credit_excess_rebuilt;
  (* keep *) logic [StepHighW-1:0] refill_high_up;
  (* keep *) logic [StepHighW-1:0] refill_high_down;
  (* keep *) logic [StepHighW-1:0] excess_high_up;
  (* keep *) logic [StepHighW-1:0] excess_high_down;
  logic [StepLowW+1:0] refill_low_step;
  logic [StepLowW+1:0] excess_low_step;
  logic [CreditW-1:0] credit_refill_spent;
  logic [CreditW-1:0] credit_excess_spent;
  logic [CreditW-1:0] credit_refill_next;
  logic [CreditW-1:0] credit_excess_next;
  logic credit_ok;

  // Record decode
  logic is_header;
  logic is_record;
  logic is_trailer;
  logic token_taken;
  logic [TotsW-1:0] packed_tots;
  logic [RecordMaxW-1:0] record_bits;
  logic [RecordLenW-1:0] record_len;
  logic signed [HitCountW:0] hit_count;
  logic [FragBitsW-1:0] frag_bits_after;
  logic [SizeLowW:0] frag_low_after;
  (* keep *) logic [FragBitsW-SizeLowW-1:0] frag_high_up;
  (* keep *) logic [FragRegionsW-1:0] frag_regions_up;
  logic size_near;
  logic [RecordLenW-1:0] size_left;
  logic [RecordLenW-1:0] headroom_units;
  logic [RecordLenW-1:0] room_units;
  logic [WordBitW-1:0] word_offset;
  logic [WordBitW:0] word_fill;
  logic word_done;
  logic needs_page;
  logic page_ok;
  logic size_ok;
  logic keep_record;
  logic cut_record;
  logic take_page;
  logic spare_wait;

  // Close decisions
  logic close_deadline;
  logic close_trailer;
  logic close_header;
  logic close_now;
  logic partial_word;
  logic flush_issue;
  logic count_now;
  logic count_clear;
  logic count_resolve;

  // Pack stage
  pack_t pack;
  pack_t pack_next;
  logic pack_valid;
  logic pack_flush;
  logic [RecordMaxW-1:0] pack_record;
  logic [WordBitW-1:0] pack_offset;
  logic pack_word_done;
  logic [BufAddrW-1:0] pack_address;
  logic [BufWordW-1:0] assembly;
  logic [ShiftW-1:0] shifted;
  logic pack_push;
  gld_buf_write_t pack_write;

  // Write queue
  logic queue_in_ready;
  logic [QueueCountW-1:0] queue_count;
  logic queue_room;
  logic [BufAddrW-1:0] write_address;
  logic [BufWordW-1:0] write_data;
  logic data_in_ready;
  logic data_out_valid;
  logic [QueueCountW-1:0] data_count;

  // Link write
  link_t link;
  link_t link_next;
  logic link_pending;
  gld_link_write_t link_pending_write;
  logic link_room;
  logic link_take_issue;
  logic link_final_issue;

  logic done_accept;

  // Copy mismatches
  logic fsm_mismatch;
  logic chain_mismatch;
  logic length_mismatch;
  logic frag_entry_mismatch;
  logic queued_mismatch;
  logic done_request_mismatch;
  logic spare_mismatch;
  logic credit_mismatch;
  logic spend_mismatch;
  logic link_mismatch;
  logic pack_mismatch;
  logic write_queue_mismatch;
  logic write_data_mismatch;

  assign is_header   = (token.kind == TokenHeader);
  assign is_record   = (token.kind == TokenRecord);
  assign is_trailer  = (token.kind == TokenTrailer);
  assign token_taken = token_valid && token_ready;

  // Compact ToT nibbles
  always_comb begin
    int unsigned rank;
    packed_tots = '0;
    rank = 0;
    for (int unsigned pixel = 0; pixel < HitMapW; pixel++) begin
      if (token.region.hit_map[pixel]) begin
        packed_tots[rank*TotW+:TotW] = token.region.tot[pixel*TotW+:TotW];
        rank = rank + 1;
      end
    end
  end

  assign record_bits = {packed_tots, token.region.hit_map, token.region.address};
  assign record_len = record_length(token.region.hit_map);
  assign hit_count = (HitCountW + 1)'($countones(token.region.hit_map));

  // Share credit
  // The balance is the refill less the pending spend, clamped at the depth. A record is kept if
  // it fits both, and the compares use only the low bits of each.
  assign credit_limit_next = CreditW'(cfg_now.credit_depth) << CreditDepthShift;
  assign credit_rate_next = CreditW'(cfg_now.credit_rate);
  assign credit_config_change = (credit_limit_next != credit_limit)
      || (credit_rate_next != credit_rate);
  assign spend_cost = CreditW'(spend) << CreditFracW;
  assign limit_units = length_units(credit_limit >> CreditFracW);
  assign refill_units = units_after_spend(credit_refill[CreditW-1:CreditFracW], spend);
  assign credit_ok = (hit_count <= hits_within(limit_units))
      && (hit_count <= hits_within(refill_units));

  // Clamp at the depth
  assign excess_units = length_units(credit_excess >> CreditFracW);
  assign credit_clamp = !credit_excess[CreditW-1] && (excess_units >= spend);
  assign credit_balance = credit_clamp ? credit_limit : credit_refill - spend_cost;

  // Register-only sums
  assign limit_low_step = {1'b0, credit_limit[StepLowW-2:0]} + StepLowW'(credit_rate);
  assign limit_high_up = credit_limit[CreditW-1:StepLowW-1] + 1'b1;
  assign credit_full_refill = {
    limit_low_step[StepLowW-1] ? limit_high_up : credit_limit[CreditW-1:StepLowW-1],
    limit_low_step[StepLowW-2:0]
  };
  assign credit_excess_rebuilt = {
    credit_refill[CreditW-1:CreditDepthShift] - credit_limit[CreditW-1:CreditDepthShift],
    credit_refill[CreditDepthShift-1:0]
  };

  assign refill_high_up = credit_refill[CreditW-1:StepLowW] + 1'b1;
  assign refill_high_down = credit_refill[CreditW-1:StepLowW] - 1'b1;
  assign excess_high_up = credit_excess[CreditW-1:StepLowW] + 1'b1;
  assign excess_high_down = credit_excess[CreditW-1:StepLowW] - 1'b1;
  assign refill_low_step = step_low(credit_refill[StepLowW-1:0], credit_rate[CreditRateW-1:0],
                                    spend);
  assign excess_low_step = step_low(credit_excess[StepLowW-1:0], credit_rate[CreditRateW-1:0],
                                    spend);

  always_comb begin
    credit_refill_spent = credit_refill;
    credit_excess_spent = credit_excess;
    credit_refill_spent[StepLowW-1:0] = refill_low_step[StepLowW-1:0];
    credit_excess_spent[StepLowW-1:0] = excess_low_step[StepLowW-1:0];
    if (refill_low_step[StepLowW+1]) begin
      credit_refill_spent[CreditW-1:StepLowW] = refill_high_down;
    end else if (refill_low_step[StepLowW]) begin
      credit_refill_spent[CreditW-1:StepLowW] = refill_high_up;
    end
    if (excess_low_step[StepLowW+1]) begin
      credit_excess_spent[CreditW-1:StepLowW] = excess_high_down;
    end else if (excess_low_step[StepLowW]) begin
      credit_excess_spent[CreditW-1:StepLowW] = excess_high_up;
    end
  end

  // A stale cycle holds the refill and the pending spend, and rebuilds the excess against the new
  // depth. The depth has no bits below CreditDepthShift.
  always_comb begin
    if (credit_stale) begin
      credit_refill_next = credit_refill;
      credit_excess_next = credit_excess_rebuilt;
    end else if (credit_clamp) begin
      credit_refill_next = credit_full_refill;
      credit_excess_next = credit_rate;
    end else begin
      credit_refill_next = credit_refill_spent;
      credit_excess_next = credit_excess_spent;
    end
  end

  // Queue and link room
  assign queue_room = (32'(queue_count) + 32'(pack_push)) < WriteQueueDepth;
  assign link_room = !link_pending || link_write_ready;
  assign spare_wait = !spare_valid && !frag_cut && !chip_reset && page_available && !quota_refused
      && (page_room < PageRoomW'(RecordMaxW));

  // Truncation order
  assign close_deadline = (state == WriterOpen) && truncate_armed && writer_truncate;

  always_comb begin
    case (state)
      WriterIdle: token_ready = 1'b1;
      WriterOpen:
      token_ready = !close_deadline && queue_room && link_room && !spare_wait && !credit_stale;
      WriterClose: token_ready = 1'b0;
      default: token_ready = 1'b0;
    endcase
  end

  assign close_trailer = (state == WriterOpen) && token_taken && is_trailer;
  assign close_header = (state == WriterOpen) && token_taken && is_header;
  assign close_now = close_deadline || close_trailer || close_header;

  // Admission in record-length units
  // Below the last 63 bits of the size limit the headroom saturates, and above it only the low
  // bits differ, which keeps a carry chain out of the decision.
  assign frag_low_after = {1'b0, frag_bits[SizeLowW-1:0]} + (SizeLowW + 1)'(record_len);
  assign frag_high_up = frag_bits[FragBitsW-1:SizeLowW] + 1'b1;
  assign frag_regions_up = frag_regions + 1'b1;
  assign frag_bits_after = {
    frag_low_after[SizeLowW] ? frag_high_up : frag_bits[FragBitsW-1:SizeLowW],
    frag_low_after[SizeLowW-1:0]
  };
  assign size_near = (frag_bits >= SizeNear);
  assign size_left = MaxFragBits[RecordLenW-1:0] - frag_bits[RecordLenW-1:0];
  assign headroom_units = size_near ? size_left : '1;
  assign room_units = length_units(CreditW'(page_room));
  assign needs_page = (hit_count > hits_within(room_units));
  assign page_ok = !needs_page || spare_valid;
  assign size_ok = (hit_count <= hits_within(headroom_units)) && (frag_regions != MaxRegions);
  assign keep_record = (state == WriterOpen) && token_taken && is_record && !frag_cut && !chip_reset
      && credit_ok && page_ok && size_ok;
  assign cut_record = token_taken && is_record && !keep_record;
  assign take_page = keep_record && needs_page;

  assign word_offset = frag_bits[WordBitW-1:0];
  assign word_fill = {1'b0, word_offset} + (WordBitW + 1)'(record_len);
  assign word_done = word_fill[WordBitW];

  // Flush of the partial word
  assign partial_word = (word_offset != '0);
  assign flush_issue = queue_room && ((close_now && partial_word) || ((state == WriterClose)
      && flush_due));

  // Truncated fragment count
  // A chip reset waits for the trailer because the parser counts the fragments it closes.
  assign count_now = (close_trailer && frag_cut && !token.truncated) || close_header;
  assign count_clear = count_pending && (state == WriterIdle) && token_taken
      && (is_header || is_trailer);
  assign count_resolve = count_clear && !(is_trailer && token.truncated);

  // Link entries
  assign link_take_issue = take_page && chain_valid;
  assign link_final_issue = link_room && chain_valid && (close_now || ((state == WriterClose)
      && final_link_due));

  // Closing descriptor
  always_comb begin
    desc_at_close = '0;
    desc_at_close.head_page = chain_valid ? head_page : '0;
    desc_at_close.words = FragWordsW'((frag_bits + FragBitsW'(UpW - 1)) >> UpShift);
    desc_at_close.regions = frag_regions;
    desc_at_close.truncated = frag_cut || close_deadline || close_header
        || (close_trailer && token.truncated);
    desc_at_close.crc_error = close_trailer && token.crc_error;
  end

  assign done_request_valid = (state == WriterClose) && !flush_due && !final_link_due
      && !pack_valid && (queue_count == '0) && !link_pending;
  assign done_accept = done_request_valid && done_request_ready;
  assign done_request_entry = frag_entry;
  assign done_request_desc = close_desc;

  assign writer_active = (state != WriterIdle);
  assign writer_entry = frag_entry;

  // Fragment state machine
  always_comb begin
    fsm_next = fsm;
    chain_next = chain;
    length_next = length;
    frag_entry_next = frag_entry;
    queued_next = queued;
    close_desc_next = close_desc;

    if (state == WriterOpen) begin
      fsm_next.truncate_armed = 1'b1;
    end

    // Kept record
    if (keep_record) begin
      length_next.frag_bits = frag_bits_after;
      length_next.frag_regions = frag_regions_up;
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
    if (cut_record && (state == WriterOpen)) begin
      fsm_next.frag_cut = 1'b1;
    end

    // Close
    if (close_now) begin
      fsm_next.state = WriterClose;
      fsm_next.flush_due = partial_word && !flush_issue;
      fsm_next.final_link_due = chain_valid && !link_final_issue;
      queued_next.header_pending = close_header;
      queued_next.pending_entry = token.entry;
      close_desc_next = desc_at_close;
      if (close_deadline) begin
        fsm_next.count_pending = 1'b1;
      end
    end
    if ((state == WriterClose) && flush_issue) begin
      fsm_next.flush_due = 1'b0;
    end
    if ((state == WriterClose) && link_final_issue) begin
      fsm_next.final_link_due = 1'b0;
    end
    if (count_clear) begin
      fsm_next.count_pending = 1'b0;
    end

    // Open from idle or on a header close
    if (((state == WriterIdle) && token_taken && is_header) || (done_accept && header_pending)) begin
      fsm_next.state = WriterOpen;
      frag_entry_next = (state == WriterIdle) ? token.entry : pending_entry;
      fsm_next.truncate_armed = 1'b0;
      chain_next.chain_valid = 1'b0;
      chain_next.page_room = '0;
      length_next.frag_bits = '0;
      length_next.frag_regions = '0;
      fsm_next.frag_cut = 1'b0;
      queued_next.header_pending = 1'b0;
    end else if (done_accept) begin
      fsm_next.state = WriterIdle;
    end
  end

  gld_tmr_reg #(
      .T(writer_fsm_t)
  ) u_tmr_state (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (fsm_next),
      .value   (fsm),
      .mismatch(fsm_mismatch)
  );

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

  gld_tmr_reg #(
      .T(length_t)
  ) u_tmr_length (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (length_next),
      .value   (length),
      .mismatch(length_mismatch)
  );

  gld_tmr_reg #(
      .T(logic [EntryW-1:0])
  ) u_tmr_frag_entry (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (frag_entry_next),
      .value   (frag_entry),
      .mismatch(frag_entry_mismatch)
  );

  gld_tmr_reg #(
      .T(queued_t)
  ) u_tmr_queued_request (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (queued_next),
      .value   (queued),
      .mismatch(queued_mismatch)
  );

  gld_tmr_reg #(
      .T(desc_t)
  ) u_tmr_done_request (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (close_desc_next),
      .value   (close_desc),
      .mismatch(done_request_mismatch)
  );

  assign state = fsm.state;
  assign truncate_armed = fsm.truncate_armed;
  assign frag_cut = fsm.frag_cut;
  assign count_pending = fsm.count_pending;
  assign flush_due = fsm.flush_due;
  assign final_link_due = fsm.final_link_due;
  assign chain_valid = chain.chain_valid;
  assign head_page = chain.head_page;
  assign current_page = chain.current_page;
  assign page_room = chain.page_room;
  assign frag_bits = length.frag_bits;
  assign frag_regions = length.frag_regions;
  assign header_pending = queued.header_pending;
  assign pending_entry = queued.pending_entry;

  // Spare page
  assign page_request = (state == WriterOpen) && !spare_valid && !frag_cut;
  assign spare_return_valid = spare_valid && (state != WriterOpen);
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
  assign spare_page  = spare.spare_page;

  // Share credit
  // After a depth or rate change the excess is rebuilt for one stale cycle while records wait.
  always_comb begin
    credit_next.credit_limit = credit_limit_next;
    credit_next.credit_rate = credit_rate_next;
    credit_next.credit_stale = credit_config_change;
    credit_next.credit_refill = credit_refill_next;
    credit_next.credit_excess = credit_excess_next;
  end

  gld_tmr_reg #(
      .T(credit_t),
      .RESET_VALUE(CreditReset)
  ) u_tmr_credit (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (credit_next),
      .value   (credit),
      .mismatch(credit_mismatch)
  );

  assign credit_limit = credit.credit_limit;
  assign credit_rate = credit.credit_rate;
  assign credit_stale = credit.credit_stale;
  assign credit_refill = credit.credit_refill;
  assign credit_excess = credit.credit_excess;

  // Length of the record kept this cycle, spent from the balance on the next cycle that is not
  // stale
  assign spend_next = credit_stale ? spend : (keep_record ? record_len : '0);

  gld_tmr_reg #(
      .T(logic [RecordLenW-1:0])
  ) u_tmr_spend (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (spend_next),
      .value   (spend),
      .mismatch(spend_mismatch)
  );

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

  // Pack stage
  always_comb begin
    pack_next.pack_valid = keep_record || flush_issue;
    pack_next.pack_flush = flush_issue;
    pack_next.pack_offset = word_offset;
    pack_next.pack_word_done = word_done;
    pack_next.pack_address = {current_page, frag_bits[WordBitW+:WordIndexW]};
  end

  gld_tmr_reg #(
      .T(pack_t)
  ) u_tmr_pack (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (pack_next),
      .value   (pack),
      .mismatch(pack_mismatch)
  );

  assign pack_valid = pack.pack_valid;
  assign pack_flush = pack.pack_flush;
  assign pack_offset = pack.pack_offset;
  assign pack_word_done = pack.pack_word_done;
  assign pack_address = pack.pack_address;

  // Record bits, payload
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pack_record <= '0;
    end else begin
      pack_record <= record_bits;
    end
  end

  assign shifted = ShiftW'(pack_record) << pack_offset;
  assign pack_push = pack_valid && (pack_flush || pack_word_done);
  assign pack_write.address = pack_address;
  assign pack_write.data = pack_flush ? assembly : (assembly | shifted[BufWordW-1:0]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      assembly <= '0;
    end else if (pack_valid) begin
      if (pack_flush) begin
        assembly <= '0;
      end else if (pack_word_done) begin
        assembly <= BufWordW'(shifted[ShiftW-1:BufWordW]);
      end else begin
        assembly <= assembly | shifted[BufWordW-1:0];
      end
    end
  end

  // Write queue
  // Addresses and data go in two queues that push and pop together, so that only the addresses
  // take the protected slots and the 128-bit data stays plain.
  gld_fifo #(
      .T           (logic [BufAddrW-1:0]),
      .DEPTH       (WriteQueueDepth),
      .PROTECT_DATA(1'b1)
  ) u_write_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (pack_push),
      .in_ready    (queue_in_ready),
      .in_data     (pack_write.address),
      .out_valid   (buf_write_valid),
      .out_ready   (buf_write_ready),
      .out_data    (write_address),
      .count       (queue_count),
      .tmr_mismatch(write_queue_mismatch)
  );

  gld_fifo #(
      .T    (logic [BufWordW-1:0]),
      .DEPTH(WriteQueueDepth)
  ) u_write_data (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (pack_push),
      .in_ready    (data_in_ready),
      .in_data     (pack_write.data),
      .out_valid   (data_out_valid),
      .out_ready   (buf_write_ready),
      .out_data    (write_data),
      .count       (data_count),
      .tmr_mismatch(write_data_mismatch)
  );

  assign buf_write = '{address: write_address, data: write_data};
  assign buf_write_urgent = (32'(queue_count) == WriteQueueDepth) || (state == WriterClose);

  // Counter increments, statistics
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      region_truncated   <= 1'b0;
      fragment_truncated <= 1'b0;
    end else begin
      region_truncated   <= cut_record;
      fragment_truncated <= count_now || count_resolve;
    end
  end

  // Upset report
  assign tmr_mismatch = fsm_mismatch || chain_mismatch || length_mismatch || frag_entry_mismatch
      || queued_mismatch || done_request_mismatch || spare_mismatch || credit_mismatch
      || spend_mismatch || link_mismatch || pack_mismatch || write_queue_mismatch
      || write_data_mismatch;

`ifndef SYNTHESIS
  cfg_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(cfg_now));

  token_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      token_valid && !token_ready |=> token_valid && $stable(
      token
  ));

  done_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_request_valid && !done_request_ready |=> done_request_valid
      && $stable(
      done_request_desc
  ) && $stable(
      done_request_entry
  ));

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
  )) || ((state == WriterOpen) && spare_valid && $stable(
      spare_page
  )));

  write_queue_push_a :
  assert property (@(posedge clk) disable iff (!rst_n) pack_push |-> queue_in_ready);

  link_not_overwritten_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_take_issue |-> !link_pending || link_write_ready);

  grant_only_on_request_a :
  assert property (@(posedge clk) disable iff (!rst_n) page_grant |-> page_request);

  // Credit terms kept ahead
  credit_ahead_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      !credit_stale |-> (credit_balance <= credit_limit) && (credit_refill >= spend_cost)
      && (credit_excess == credit_refill - credit_limit));

  credit_limit_aligned_a :
  assert property (@(posedge clk) disable iff (!rst_n) credit_limit[CreditDepthShift-1:0] == '0);

  // The balance follows from the last one, the rate and the spend
  credit_step_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      !credit_stale && !$past(
      credit_stale
  ) && $stable(
      credit_limit
  ) && $stable(
      credit_rate
  ) |-> credit_balance == (($past(
      credit_balance
  ) + credit_rate - spend_cost > credit_limit) ? credit_limit : $past(
      credit_balance
  ) + credit_rate - spend_cost));

  // Kept records are covered by the balance
  credit_covers_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      keep_record |-> !credit_stale && (CreditW'(record_len) << CreditFracW) <= credit_balance);

  // Hit-count compares give the length compares
  hit_compares_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (credit_ok == ((record_len <= limit_units) && (record_len <= refill_units)))
      && (needs_page == (record_len > room_units))
      && (size_ok == ((record_len <= headroom_units) && (frag_regions != MaxRegions))));

  // Size limit units
  size_units_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (frag_bits <= MaxFragBits) && (32'(headroom_units) == ((32'(MaxFragBits - frag_bits) > 63) ?
      63 : 32'(MaxFragBits - frag_bits))) && (frag_bits_after == frag_bits + FragBitsW'(record_len)));

  // A record needing a page waits for the spare unless the chip is refused
  spare_taken_a :
  assert property (@(posedge clk) disable iff (!rst_n) take_page |-> spare_valid && !page_grant);

  // Spare outside the chain
  spare_not_in_chain_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      spare_valid && chain_valid && (state != WriterIdle) |-> spare_page != current_page);

  // Records cut during chip reset
  reset_record_cut_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      chip_reset && token_taken && is_record |-> !take_page ##1 region_truncated && !pack_valid
      && $stable(
      frag_regions
  ));

  // Deferred count resolved before reopen
  count_pending_closed_a :
  assert property (@(posedge clk) disable iff (!rst_n) count_pending |-> state != WriterOpen);

  // Deadline stops intake, marks descriptor
  deadline_truncates_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      close_deadline |=> !token_ready && done_request_desc.truncated);

  // Page room bound
  page_room_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) page_room <= PageRoomW'(PageBits));

  zero_words_no_chain_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_request_valid |-> (done_request_desc.words == '0) == (done_request_desc.regions == '0));

  // Address and data queues in step
  write_queues_aligned_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (data_count == queue_count) && (data_in_ready == queue_in_ready)
      && (data_out_valid == buf_write_valid));
`endif

endmodule
