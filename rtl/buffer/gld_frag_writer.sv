// Fragment writer, one per chip
//
// We take the chip's tokens, keep or cut each record, and close the fragment on its trailer, on
// the next header or at its deadline. A record is kept when the share credit, a spare page (if it
// needs one) and the descriptor's size limit allow it, and the done request goes up once the last
// word and link entry are written. A last word of one to three lanes also goes into the
// descriptor. Tokens enter through a two-entry skid buffer, and packing, the page chain and the
// share credit sit in modules of their own below this one. A chip reset keeps the fragment open
// and cuts its records, because the parser still sends the trailer.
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
  localparam logic [FragRegionsW-1:0] MaxRegions = '1;
  localparam int unsigned DescFieldsW = $bits(desc_t) - $bits(gld_tail_t);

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
    logic [FragBitsW-1:0] frag_bits;
    logic [FragRegionsW-1:0] frag_regions;
    logic size_near;
  } length_t;

  typedef struct packed {
    logic header_pending;
    logic [EntryW-1:0] pending_entry;
  } queued_t;

  // Token fields that the writer reads, but the region, and the record's length and hit count
  typedef struct packed {
    gld_token_kind_e kind;
    logic [EntryW-1:0] entry;
    logic crc_error;
    logic truncated;
    logic [RecordLenW-1:0] record_len;
    logic signed [HitCountW:0] hit_count;
  } intake_control_t;

  // The counts of the empty region that the skid buffer's payload resets to
  localparam intake_control_t IntakeReset = '{
      kind: TokenHeader,
      entry: '0,
      crc_error: 1'b0,
      truncated: 1'b0,
      record_len: record_length('0),
      hit_count: '0
  };

  // Units of the descriptor's size limit
  localparam int unsigned SizeLowW = RecordLenW + 1;
  localparam logic [FragBitsW-1:0] SizeNear = MaxFragBits - FragBitsW'({RecordLenW{1'b1}});

  // Fragment state
  writer_fsm_t fsm;
  writer_fsm_t fsm_next;
  length_t length;
  length_t length_next;
  queued_t queued;
  queued_t queued_next;
  logic [EntryW-1:0] frag_entry_next;
  gld_writer_state_e state;
  logic [EntryW-1:0] frag_entry;
  logic truncate_armed;
  logic [FragBitsW-1:0] frag_bits;
  logic [FragRegionsW-1:0] frag_regions;
  logic frag_cut;
  logic count_pending;
  logic header_pending;
  logic [EntryW-1:0] pending_entry;
  logic flush_due;
  logic final_link_due;
  logic fragment_start;
  desc_t close_desc;
  desc_t desc_at_close;
  logic [DescFieldsW-1:0] close_fields;
  logic [DescFieldsW-1:0] close_fields_next;
  gld_tail_t close_tail;
  gld_tail_t unused_close_tail;

  // Page chain and spare page
  logic chain_valid;
  logic [PageW-1:0] head_page;
  logic [PageW-1:0] current_page;
  logic [PageRoomW-1:0] page_room;
  logic spare_valid;
  logic spare_wait;
  logic link_room;
  logic link_pending;
  logic link_final_issue;

  // Share credit
  logic credit_ok;
  logic credit_stale;

  // Token skid buffer
  intake_control_t token_control;
  intake_control_t intake_control;
  gld_region_t intake_region;
  logic intake_valid;
  logic intake_ready;

  // Record decode
  logic is_header;
  logic is_record;
  logic is_trailer;
  logic token_taken;
  logic [RecordLenW-1:0] record_len;
  logic signed [HitCountW:0] hit_count;
  logic [FragBitsW-1:0] frag_bits_after;
  logic [SizeLowW:0] frag_low_after;
  (* keep *) logic [FragBitsW-SizeLowW-1:0] frag_high_up;
  (* keep *) logic [FragRegionsW-1:0] frag_regions_up;
  logic size_near;
  logic size_near_after;
  logic [RecordLenW-1:0] size_left;
  logic [RecordLenW-1:0] headroom_units;
  logic [RecordLenW-1:0] room_units;
  logic [WordBitW-1:0] word_offset;
  logic [WordBitW:0] word_fill;
  logic word_done;
  logic [BufAddrW-1:0] word_address;
  logic needs_page;
  logic page_ok;
  logic size_ok;
  (* keep *) logic keep_ready;
  (* keep *) logic take_ready;
  logic keep_record;
  logic cut_record;
  logic take_page;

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

  // Pack stage and write queue
  logic pack_valid;
  logic queue_room;
  logic [QueueCountW-1:0] queue_count;

  logic done_accept;

  // Copy mismatches
  logic intake_mismatch;
  logic fsm_mismatch;
  logic length_mismatch;
  logic frag_entry_mismatch;
  logic queued_mismatch;
  logic done_request_mismatch;
  logic chain_mismatch;
  logic credit_mismatch;
  logic packer_mismatch;

  // Token intake
  // The filter's stage handshakes and its CAM load wait on this ready, so we take it from a
  // register. A token held here meets stop orders on the edge the writer takes it, as a token
  // that arrives later would. The record's length and hit count are counted on the way in, which
  // keeps the population count out of the keep decision.
  always_comb begin
    token_control.kind = token.kind;
    token_control.entry = token.entry;
    token_control.crc_error = token.crc_error;
    token_control.truncated = token.truncated;
    token_control.record_len = record_length(token.region.hit_map);
    token_control.hit_count = (HitCountW + 1)'($countones(token.region.hit_map));
  end

  gld_skid #(
      .control_t    (intake_control_t),
      .payload_t    (gld_region_t),
      .RESET_CONTROL(IntakeReset)
  ) u_intake (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (token_valid),
      .in_ready    (token_ready),
      .in_control  (token_control),
      .in_payload  (token.region),
      .out_valid   (intake_valid),
      .out_ready   (intake_ready),
      .out_control (intake_control),
      .out_payload (intake_region),
      .tmr_mismatch(intake_mismatch)
  );

  assign is_header = (intake_control.kind == TokenHeader);
  assign is_record = (intake_control.kind == TokenRecord);
  assign is_trailer = (intake_control.kind == TokenTrailer);
  assign token_taken = intake_valid && intake_ready;

  assign record_len = intake_control.record_len;
  assign hit_count = intake_control.hit_count;

  // Truncation order
  assign close_deadline = (state == WriterOpen) && truncate_armed && writer_truncate;

  always_comb begin
    case (state)
      WriterIdle: intake_ready = 1'b1;
      WriterOpen:
      intake_ready = !close_deadline && queue_room && link_room && !spare_wait && !credit_stale;
      WriterClose: intake_ready = 1'b0;
      default: intake_ready = 1'b0;
    endcase
  end

  assign close_trailer = (state == WriterOpen) && token_taken && is_trailer;
  assign close_header = (state == WriterOpen) && token_taken && is_header;
  assign close_now = close_deadline || close_trailer || close_header;

  // Admission in record-length units
  // Below the last 63 bits of the size limit the headroom saturates, and above it only the low
  // bits differ. Whether the fragment is that near the limit is registered with its length, so
  // the wide compare runs beside the decision and not ahead of it.
  assign frag_low_after = {1'b0, frag_bits[SizeLowW-1:0]} + (SizeLowW + 1)'(record_len);
  assign frag_high_up = frag_bits[FragBitsW-1:SizeLowW] + 1'b1;
  assign frag_regions_up = frag_regions + 1'b1;
  assign frag_bits_after = {
    frag_low_after[SizeLowW] ? frag_high_up : frag_bits[FragBitsW-1:SizeLowW],
    frag_low_after[SizeLowW-1:0]
  };
  assign size_near_after = (frag_bits_after >= SizeNear);
  assign size_left = MaxFragBits[RecordLenW-1:0] - frag_bits[RecordLenW-1:0];
  assign headroom_units = size_near ? size_left : '1;
  assign room_units = length_units(CreditW'(page_room));
  assign needs_page = (hit_count > hits_within(room_units));
  assign page_ok = !needs_page || spare_valid;
  assign size_ok = (hit_count <= hits_within(headroom_units)) && (frag_regions != MaxRegions);

  // The credit decision settles last, at the end of the share credit's sums. It therefore enters
  // the kept record and the page take through one gate each, behind the other conditions, and
  // the kept nets stop synthesis from moving it back in front of their fan-out.
  assign keep_ready = (state == WriterOpen) && token_taken && is_record && !frag_cut
      && !chip_reset && page_ok && size_ok;
  assign take_ready = keep_ready && needs_page;
  assign keep_record = keep_ready && credit_ok;
  assign take_page = take_ready && credit_ok;
  assign cut_record = token_taken && is_record && !keep_record;

  assign word_offset = frag_bits[WordBitW-1:0];
  assign word_fill = {1'b0, word_offset} + (WordBitW + 1)'(record_len);
  assign word_done = word_fill[WordBitW];
  assign word_address = {current_page, frag_bits[WordBitW+:WordIndexW]};

  // Flush of the partial word
  assign partial_word = (word_offset != '0);
  assign flush_issue = queue_room && ((close_now && partial_word) || ((state == WriterClose)
      && flush_due));

  // Truncated fragment count
  // A chip reset waits for the trailer because the parser counts the fragments it closes.
  assign count_now = (close_trailer && frag_cut && !intake_control.truncated) || close_header;
  assign count_clear = count_pending && (state == WriterIdle) && token_taken
      && (is_header || is_trailer);
  assign count_resolve = count_clear && !(is_trailer && intake_control.truncated);

  // Closing descriptor
  always_comb begin
    desc_at_close = '0;
    desc_at_close.head_page = chain_valid ? head_page : '0;
    desc_at_close.words = FragWordsW'((frag_bits + FragBitsW'(UpW - 1)) >> UpShift);
    desc_at_close.regions = frag_regions;
    desc_at_close.truncated = frag_cut || close_deadline || close_header
        || (close_trailer && intake_control.truncated);
    desc_at_close.crc_error = close_trailer && intake_control.crc_error;
  end

  assign unused_close_tail = desc_at_close.tail;

  assign done_request_valid = (state == WriterClose) && !flush_due && !final_link_due
      && !pack_valid && (queue_count == '0) && !link_pending;
  assign done_accept = done_request_valid && done_request_ready;
  assign done_request_entry = frag_entry;
  assign done_request_desc = close_desc;

  assign writer_active = (state != WriterIdle);
  assign writer_entry = frag_entry;

  // Open from idle or on a header close
  assign fragment_start = ((state == WriterIdle) && token_taken && is_header)
      || (done_accept && header_pending);

  // Fragment state machine
  always_comb begin
    fsm_next = fsm;
    length_next = length;
    frag_entry_next = frag_entry;
    queued_next = queued;
    close_fields_next = close_fields;

    if (state == WriterOpen) begin
      fsm_next.truncate_armed = 1'b1;
    end

    // Kept record
    if (keep_record) begin
      length_next.frag_bits = frag_bits_after;
      length_next.frag_regions = frag_regions_up;
      length_next.size_near = size_near_after;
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
      queued_next.pending_entry = intake_control.entry;
      close_fields_next = desc_at_close[DescFieldsW-1:0];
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

    // Open
    if (fragment_start) begin
      fsm_next.state = WriterOpen;
      frag_entry_next = (state == WriterIdle) ? intake_control.entry : pending_entry;
      fsm_next.truncate_armed = 1'b0;
      length_next.frag_bits = '0;
      length_next.frag_regions = '0;
      length_next.size_near = 1'b0;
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

  // The tail lanes come from the packer's plain register, filled before the done request rises
  gld_tmr_reg #(
      .T(logic [DescFieldsW-1:0])
  ) u_tmr_done_request (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (close_fields_next),
      .value   (close_fields),
      .mismatch(done_request_mismatch)
  );

  assign close_desc = desc_t'({close_tail, close_fields});

  assign state = fsm.state;
  assign truncate_armed = fsm.truncate_armed;
  assign frag_cut = fsm.frag_cut;
  assign count_pending = fsm.count_pending;
  assign flush_due = fsm.flush_due;
  assign final_link_due = fsm.final_link_due;
  assign frag_bits = length.frag_bits;
  assign frag_regions = length.frag_regions;
  assign size_near = length.size_near;
  assign header_pending = queued.header_pending;
  assign pending_entry = queued.pending_entry;

  // Page chain, spare page and link writes
  gld_page_chain #(
      .Chip(Chip)
  ) u_chain (
      .clk               (clk),
      .rst_n             (rst_n),
      .chip_reset        (chip_reset),
      .fragment_active   (writer_active),
      .fragment_open     (state == WriterOpen),
      .fragment_closing  (state == WriterClose),
      .fragment_start    (fragment_start),
      .frag_cut          (frag_cut),
      .close_now         (close_now),
      .final_link_due    (final_link_due),
      .keep_record       (keep_record),
      .take_page         (take_page),
      .record_len        (record_len),
      .spare_wait        (spare_wait),
      .link_room         (link_room),
      .link_final_issue  (link_final_issue),
      .link_pending      (link_pending),
      .spare_valid       (spare_valid),
      .chain_valid       (chain_valid),
      .head_page         (head_page),
      .current_page      (current_page),
      .page_room         (page_room),
      .page_request      (page_request),
      .page_grant        (page_grant),
      .page_granted      (page_granted),
      .page_available    (page_available),
      .quota_refused     (quota_refused),
      .spare_return_valid(spare_return_valid),
      .spare_return_ready(spare_return_ready),
      .spare_return_page (spare_return_page),
      .link_write_valid  (link_write_valid),
      .link_write_ready  (link_write_ready),
      .link_write        (link_write),
      .tmr_mismatch      (chain_mismatch)
  );

  // Share credit
  gld_share_credit u_credit (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_depth   (cfg_now.credit_depth),
      .cfg_rate    (cfg_now.credit_rate),
      .keep_record (keep_record),
      .record_len  (record_len),
      .hit_count   (hit_count),
      .credit_ok   (credit_ok),
      .credit_stale(credit_stale),
      .tmr_mismatch(credit_mismatch)
  );

  // Record packing and write queue
  gld_record_packer #(
      .QueueDepth(WriteQueueDepth)
  ) u_packer (
      .clk             (clk),
      .rst_n           (rst_n),
      .region          (intake_region),
      .keep_record     (keep_record),
      .flush_issue     (flush_issue),
      .word_offset     (word_offset),
      .word_done       (word_done),
      .word_address    (word_address),
      .fragment_closing(state == WriterClose),
      .fragment_start  (fragment_start),
      .pack_valid      (pack_valid),
      .queue_room      (queue_room),
      .queue_count     (queue_count),
      .buf_write_valid (buf_write_valid),
      .buf_write_urgent(buf_write_urgent),
      .buf_write_ready (buf_write_ready),
      .buf_write       (buf_write),
      .tail            (close_tail),
      .tmr_mismatch    (packer_mismatch)
  );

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
  assign tmr_mismatch = intake_mismatch || fsm_mismatch || length_mismatch || frag_entry_mismatch || queued_mismatch
      || done_request_mismatch || chain_mismatch || credit_mismatch || packer_mismatch;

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

  // Counts taken on the way in
  intake_counts_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      intake_valid && is_record |-> record_len == record_length(
      intake_region.hit_map
  ) && 32'(hit_count) == $countones(
      intake_region.hit_map
  ));

  // Hit-count compares give the length compares
  hit_compares_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (needs_page == (record_len > room_units))
      && (size_ok == ((record_len <= headroom_units) && (frag_regions != MaxRegions))));

  // Size limit units
  size_units_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (frag_bits <= MaxFragBits) && (32'(headroom_units) == ((32'(MaxFragBits - frag_bits) > 63) ?
      63 : 32'(MaxFragBits - frag_bits))) && (frag_bits_after == frag_bits + FragBitsW'(record_len)));

  // Registered nearness to the size limit
  size_near_a :
  assert property (@(posedge clk) disable iff (!rst_n) size_near == (frag_bits >= SizeNear));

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
      close_deadline |=> !intake_ready && done_request_desc.truncated);

  // Tail lanes hold only the words of a partial last word
  for (genvar lane = 0; lane < TailLanes; lane++) begin : gen_tail_check
    tail_lane_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        done_request_valid && ((32'(done_request_desc.words) % LanesPerWord == 0)
        || (lane >= 32'(done_request_desc.words) % LanesPerWord)) |-> done_request_desc.tail[lane] == '0);
  end

  zero_words_no_chain_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_request_valid |-> (done_request_desc.words == '0) == (done_request_desc.regions == '0));
`endif

endmodule
