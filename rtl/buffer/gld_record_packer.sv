// Record packer of one fragment writer
//
// We re-encode a kept region as a record (address, hit map and the ToT nibbles of its hits only)
// and shift it into a 128-bit assembly word one cycle later, at the bit offset the writer gives.
// A word that fills, or a flush at the end of a fragment, goes into a two-word write queue
// towards the buffer SRAM. A flushed word of one to three lanes is also kept for the fragment's
// descriptor and is never read, so its write is not marked full. The write is urgent while the
// queue is full or the fragment is closing.
module gld_record_packer
  import gld_pkg::*;
  import gld_buf_pkg::*;
#(
    parameter int unsigned QueueDepth = 2
) (
    input logic clk,
    input logic rst_n,

    // Record from the writer
    input gld_region_t                region,
    input logic                       keep_record,
    input logic                       flush_issue,
    input logic        [WordBitW-1:0] word_offset,
    input logic                       word_done,
    input logic        [BufAddrW-1:0] word_address,
    input logic                       fragment_closing,
    input logic                       fragment_start,

    // Pack and queue state
    output logic                            pack_valid,
    output logic                            queue_room,
    output logic [$clog2(QueueDepth+1)-1:0] queue_count,

    // Buffer SRAM
    output logic           buf_write_valid,
    output logic           buf_write_urgent,
    input  logic           buf_write_ready,
    output gld_buf_write_t buf_write,

    // Lanes of the fragment's last word when it is partial
    output gld_tail_t tail,

    // Upset report
    output logic tmr_mismatch
);

  localparam int unsigned QueueCountW = $clog2(QueueDepth + 1);
  localparam int unsigned TotsW = HitMapW * TotW;
  localparam int unsigned ShiftW = BufWordW + RecordMaxW;

  // Protected groups
  typedef struct packed {
    logic pack_valid;
    logic pack_flush;
    logic [WordBitW-1:0] pack_offset;
    logic pack_word_done;
    logic [BufAddrW-1:0] pack_address;
  } pack_t;

  typedef struct packed {
    logic [BufAddrW-1:0] address;
    logic full;
  } write_tag_t;

  // Record encode
  logic [TotsW-1:0] packed_tots;
  logic [RecordMaxW-1:0] record_bits;

  // Pack stage
  pack_t pack;
  pack_t pack_next;
  logic pack_flush;
  logic [RecordMaxW-1:0] pack_record;
  logic [WordBitW-1:0] pack_offset;
  logic pack_word_done;
  logic [BufAddrW-1:0] pack_address;
  logic [BufWordW-1:0] assembly;
  logic [ShiftW-1:0] shifted;
  logic flush_partial;
  logic pack_push;
  gld_buf_write_t pack_write;

  // Write queue
  logic queue_in_ready;
  write_tag_t pack_tag;
  write_tag_t write_tag;
  logic [BufWordW-1:0] write_data;
  logic data_in_ready;
  logic data_out_valid;
  logic [QueueCountW-1:0] data_count;

  // Copy mismatches
  logic pack_mismatch;
  logic write_queue_mismatch;
  logic write_data_mismatch;

  // Compact ToT nibbles
  always_comb begin
    int unsigned rank;
    packed_tots = '0;
    rank = 0;
    for (int unsigned pixel = 0; pixel < HitMapW; pixel++) begin
      if (region.hit_map[pixel]) begin
        packed_tots[rank*TotW+:TotW] = region.tot[pixel*TotW+:TotW];
        rank = rank + 1;
      end
    end
  end

  assign record_bits = {packed_tots, region.hit_map, region.address};

  // Pack stage
  always_comb begin
    pack_next.pack_valid = keep_record || flush_issue;
    pack_next.pack_flush = flush_issue;
    pack_next.pack_offset = word_offset;
    pack_next.pack_word_done = word_done;
    pack_next.pack_address = word_address;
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
  assign flush_partial = (pack_offset <= WordBitW'(TailLanes * UpW));
  assign pack_push = pack_valid && (pack_flush || pack_word_done);
  assign pack_write.address = pack_address;
  assign pack_write.full = !(pack_flush && flush_partial);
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

  // Tail lanes, payload
  // A flushed word that reaches its fourth lane is read whole, so it leaves the tail at zero.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail <= '0;
    end else if (fragment_start) begin
      tail <= '0;
    end else if (pack_valid && pack_flush) begin
      tail <= flush_partial ? gld_tail_t'(assembly[TailLanes*UpW-1:0]) : '0;
    end
  end

  // Write queue
  // Addresses and full flags go in one queue and data in another. The two push and pop together,
  // so that only the addresses and flags take the protected slots and the 128-bit data stays
  // plain.
  assign queue_room = (32'(queue_count) + 32'(pack_push)) < QueueDepth;
  assign pack_tag   = '{address: pack_write.address, full: pack_write.full};

  gld_fifo #(
      .T           (write_tag_t),
      .DEPTH       (QueueDepth),
      .PROTECT_DATA(1'b1)
  ) u_write_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (pack_push),
      .in_ready    (queue_in_ready),
      .in_data     (pack_tag),
      .out_valid   (buf_write_valid),
      .out_ready   (buf_write_ready),
      .out_data    (write_tag),
      .count       (queue_count),
      .tmr_mismatch(write_queue_mismatch)
  );

  gld_fifo #(
      .T    (logic [BufWordW-1:0]),
      .DEPTH(QueueDepth)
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

  assign buf_write = '{address: write_tag.address, full: write_tag.full, data: write_data};
  assign buf_write_urgent = (32'(queue_count) == QueueDepth) || fragment_closing;

  assign tmr_mismatch = pack_mismatch || write_queue_mismatch || write_data_mismatch;

`ifndef SYNTHESIS
  write_queue_push_a :
  assert property (@(posedge clk) disable iff (!rst_n) pack_push |-> queue_in_ready);

  // Address and data queues in step
  write_queues_aligned_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (data_count == queue_count) && (data_in_ready == queue_in_ready)
      && (data_out_valid == buf_write_valid));
`endif

endmodule
