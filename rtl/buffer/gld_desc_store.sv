// Descriptor store
//
// Done requests drain by round robin into a RAM addressed by entry and chip. Each done reaches
// the table on the edge after its descriptor is written, which keeps the table from marking a
// chip done before the descriptor can be read. The descriptor is stored with its check bits and
// decoded on its way to the response register. A double error answers a descriptor of zero words
// marked corrupt. Control state is held in protected registers.
module gld_desc_store
  import gld_pkg::*;
#(
    parameter type desc_t = gld_desc_t,
    parameter type done_t = gld_done_t,
    parameter type desc_req_t = gld_desc_req_t
) (
    input logic clk,
    input logic rst_n,

    // Writers
    input  logic  [NumChips-1:0]             done_request_valid,
    output logic  [NumChips-1:0]             done_request_ready,
    input  logic  [NumChips-1:0][EntryW-1:0] done_request_entry,
    input  desc_t [NumChips-1:0]             done_request_desc,

    // Table
    output logic  done_valid,
    output done_t done,

    // Scheduler
    input  logic      desc_req_valid,
    input  desc_req_t desc_req,
    output logic      desc_rsp_valid,
    output desc_t     desc_rsp,
    output logic      desc_rsp_corrupt,

    // Error report, with the response
    output logic                    desc_corrected,
    output logic                    chain_stranded,
    output logic [       ChipW-1:0] desc_rsp_chip,
    output logic [EntryW+ChipW-1:0] desc_rsp_address,

    // Upset report
    output logic tmr_mismatch
);

  localparam int unsigned DescW = $bits(desc_t);
  localparam int unsigned DescFieldsW = DescW - $bits(gld_tail_t);
  localparam int unsigned DescAddrW = EntryW + ChipW;
  localparam int unsigned DescDepth = Entries * NumChips;
  localparam int unsigned ReadLatency = 2;
  localparam int unsigned DescCheckW = secded_check_w(DescW);
  localparam int unsigned ChainCopies = 3;
  localparam int unsigned StoredW = ChainCopies + DescCheckW + DescW;

  typedef struct packed {
    logic  valid;
    done_t done;
  } done_stage_t;

  typedef struct packed {
    logic request_valid;
    logic bypass;
    logic [DescAddrW-1:0] address;
    logic response_valid;
  } response_stage_t;

  typedef struct packed {
    logic corrected;
    logic corrupt;
    logic holds_chain;
    logic [DescAddrW-1:0] address;
  } response_status_t;

  logic [ChipW-1:0] grant_index;
  logic grant_valid;
  logic [DescAddrW-1:0] write_address;
  logic [DescAddrW-1:0] read_address;
  logic collision;
  logic read_enable;
  logic [StoredW-1:0] write_word;
  logic [StoredW-1:0] read_word;
  logic [DescCheckW-1:0] write_check;
  logic write_holds_chain;
  desc_t decoded_desc;
  logic decode_single;
  logic decode_double;
  logic [ChainCopies-1:0] read_chain;
  logic read_holds_chain;
  logic decode_counts;
  response_status_t status;
  response_status_t status_next;
  done_stage_t done_stage;
  done_stage_t done_stage_next;
  response_stage_t response;
  response_stage_t response_next;
  desc_t bypass_desc;
  desc_t desc_rsp_next;
  logic [DescFieldsW-1:0] bypass_fields;
  logic [DescFieldsW-1:0] desc_rsp_fields;
  gld_tail_t bypass_tail;
  gld_tail_t desc_rsp_tail;

  // Upset flags
  logic arb_mismatch;
  logic done_mismatch;
  logic response_mismatch;
  logic bypass_mismatch;
  logic desc_rsp_mismatch;
  logic status_mismatch;

  gld_rr_arb #(
      .N(NumChips)
  ) u_done_arb (
      .clk         (clk),
      .rst_n       (rst_n),
      .request     (done_request_valid),
      .advance     (1'b1),
      .grant       (done_request_ready),
      .grant_index (grant_index),
      .grant_valid (grant_valid),
      .tmr_mismatch(arb_mismatch)
  );

  assign write_address = {done_request_entry[grant_index], grant_index};
  assign read_address = {desc_req.entry, desc_req.chip};

  // Read-during-write bypass
  assign collision = grant_valid && (write_address == read_address);
  assign read_enable = desc_req_valid && !collision;

  // Stored word: chain flag in three copies, check bits, descriptor. The flag tells whether the
  // slot holds a chain even when the descriptor itself cannot be decoded.
  gld_secded_enc #(
      .DataW(DescW)
  ) u_encoder (
      .data (done_request_desc[grant_index]),
      .check(write_check)
  );

  assign write_holds_chain = (done_request_desc[grant_index].words != '0);
  assign write_word = {
    {ChainCopies{write_holds_chain}}, write_check, DescW'(done_request_desc[grant_index])
  };

  gld_ram_2p #(
      .WIDTH(StoredW),
      .DEPTH(DescDepth)
  ) u_descriptors (
      .clk          (clk),
      .write_enable (grant_valid),
      .write_address(write_address),
      .write_data   (write_word),
      .read_enable  (read_enable),
      .read_address (read_address),
      .read_data    (read_word)
  );

  gld_secded_dec #(
      .DataW(DescW)
  ) u_decoder (
      .data        (read_word[DescW-1:0]),
      .check       (read_word[DescW+:DescCheckW]),
      .data_out    (decoded_desc),
      .single_error(decode_single),
      .double_error(decode_double)
  );

  assign read_chain = read_word[StoredW-1-:ChainCopies];
  assign read_holds_chain = (read_chain[0] && read_chain[1]) || (read_chain[1] && read_chain[2])
      || (read_chain[0] && read_chain[2]);

  // Done to the table
  always_comb begin
    done_stage_next = done_stage;
    done_stage_next.valid = grant_valid;
    if (grant_valid) begin
      done_stage_next.done.entry = done_request_entry[grant_index];
      done_stage_next.done.chip  = grant_index;
    end
  end

  gld_tmr_reg #(
      .T(done_stage_t)
  ) u_tmr_done (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (done_stage_next),
      .value   (done_stage),
      .mismatch(done_mismatch)
  );

  assign done_valid = done_stage.valid;
  assign done = done_stage.done;

  // Response pipeline
  always_comb begin
    response_next.request_valid = desc_req_valid;
    response_next.bypass = desc_req_valid && collision;
    response_next.address = read_address;
    response_next.response_valid = response.request_valid;
  end

  gld_tmr_reg #(
      .T(response_stage_t)
  ) u_tmr_response (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (response_next),
      .value   (response),
      .mismatch(response_mismatch)
  );

  assign desc_rsp_valid = response.response_valid;

  // The descriptor in the response carries the head page and the length of a read command, so
  // its register and the bypass copy are protected, unlike the RAM behind them. The tail lanes
  // are payload and stay in plain flops beside them.
  gld_tmr_reg #(
      .T(logic [DescFieldsW-1:0])
  ) u_tmr_bypass_desc (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (desc_req_valid && collision),
      .next    (done_request_desc[grant_index][DescFieldsW-1:0]),
      .value   (bypass_fields),
      .mismatch(bypass_mismatch)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bypass_tail <= '0;
    end else if (desc_req_valid && collision) begin
      bypass_tail <= done_request_desc[grant_index].tail;
    end
  end

  assign bypass_desc   = desc_t'({bypass_tail, bypass_fields});

  assign decode_counts = response.request_valid && !response.bypass;

  // The double-error flag settles last, after the syndrome has been matched against every
  // column, so the clear of a corrupt descriptor is applied behind the register with the stored
  // flag. The register itself takes the corrected word or the bypass copy.
  assign desc_rsp_next = response.bypass ? bypass_desc : decoded_desc;

  gld_tmr_reg #(
      .T(logic [DescFieldsW-1:0])
  ) u_tmr_desc_rsp (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (response.request_valid),
      .next    (desc_rsp_next[DescFieldsW-1:0]),
      .value   (desc_rsp_fields),
      .mismatch(desc_rsp_mismatch)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_rsp_tail <= '0;
    end else if (response.request_valid) begin
      desc_rsp_tail <= desc_rsp_next.tail;
    end
  end

  assign desc_rsp = status.corrupt ? '0 : desc_t'({desc_rsp_tail, desc_rsp_fields});

  // Decode outcome, with the response
  assign status_next.corrected = decode_counts && decode_single;
  assign status_next.corrupt = decode_counts && decode_double;
  assign status_next.holds_chain = read_holds_chain;
  assign status_next.address = response.address;

  gld_tmr_reg #(
      .T(response_status_t)
  ) u_tmr_status (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (response.request_valid),
      .next    (status_next),
      .value   (status),
      .mismatch(status_mismatch)
  );

  assign desc_rsp_corrupt = desc_rsp_valid && status.corrupt;
  assign desc_corrected = desc_rsp_valid && status.corrected;
  assign chain_stranded = desc_rsp_corrupt && status.holds_chain;
  assign desc_rsp_chip = status.address[ChipW-1:0];
  assign desc_rsp_address = status.address;

  assign tmr_mismatch = arb_mismatch || done_mismatch || response_mismatch || bypass_mismatch
      || desc_rsp_mismatch || status_mismatch;

`ifndef SYNTHESIS
  // The split into protected fields and plain tail lanes needs the tail on top
  initial begin
    desc_t tail_only;
    tail_only = '0;
    tail_only.tail = '1;
    tail_on_top_a : assert (tail_only[DescFieldsW-1:0] == '0 && &tail_only[DescW-1:DescFieldsW]);
  end

  // Descriptors written so far
  desc_t written_desc[DescDepth];
  logic [DescDepth-1:0] written_valid;
  desc_t expected_desc;
  logic expected_known;
  logic [DescAddrW-1:0] done_address;
  logic expected_known_read;

  always_ff @(posedge clk) begin
    expected_known_read <= written_valid[read_address];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_valid <= '0;
    end else if (grant_valid) begin
      written_valid[write_address] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (grant_valid) begin
      written_desc[write_address] <= done_request_desc[grant_index];
    end
  end

  assign expected_desc  = collision ? done_request_desc[grant_index] : written_desc[read_address];
  assign expected_known = collision || written_valid[read_address];
  assign done_address   = {done.entry, done.chip};

  // Done names the chip granted
  done_matches_grant_a :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> $past(
      done_request_valid & done_request_ready
  ) == (NumChips'(1) << done.chip));

  // Done descriptor readable
  done_readable_a :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> written_valid[done_address]);

  request_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (done_request_valid & ~done_request_ready) != '0 |=> ((done_request_valid &
      $past(
      done_request_valid & ~done_request_ready
  )) == $past(
      done_request_valid & ~done_request_ready
  )));

  // Response is the last descriptor written
  response_data_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_req_valid && expected_known |-> ##ReadLatency desc_rsp_valid && (desc_rsp_corrupt
      || (desc_rsp == $past(
      expected_desc, ReadLatency
  ))));

  corrupt_is_empty_a :
  assert property (@(posedge clk) disable iff (!rst_n) desc_rsp_corrupt |-> desc_rsp == '0);

  decode_known_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      decode_counts && expected_known_read |-> !$isunknown(
      {decode_single, decode_double}
  ));
`endif

endmodule
