// SECDED codec unit test: encoder and decoder back to back at each width in use
module tb_gld_secded;

  localparam int unsigned LaneCount = 4;

  logic clk = 1'b0;
  int unsigned cycle = 0;
  int unsigned max_cycles = 200000;
  logic [LaneCount-1:0] lane_done;
  int unsigned lane_errors[LaneCount];

  always #6.25ns clk = ~clk;

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= max_cycles) begin
      $fatal(1, "WATCHDOG: no finish after %0d cycles", max_cycles);
    end
  end

  initial begin
    if (!$value$plusargs("max_cycles=%d", max_cycles)) begin
      max_cycles = 200000;
    end
    wait (lane_done == '1);
    if (lane_errors.sum() != 0) begin
      $fatal(1, "%0d errors", lane_errors.sum());
    end
    $display("TEST PASSED");
    $finish;
  end

  // Buffer words, with every pair flipped on a few of them
  tb_gld_secded_lane #(
      .DataW      (64),
      .Words      (200),
      .PairWords  (8),
      .RandomPairs(64)
  ) u_lane_64 (
      .clk   (clk),
      .done  (lane_done[0]),
      .errors(lane_errors[0])
  );

  // Descriptors with the partial last word
  tb_gld_secded_lane #(
      .DataW      (132),
      .Words      (150),
      .PairWords  (4),
      .RandomPairs(64)
  ) u_lane_132 (
      .clk   (clk),
      .done  (lane_done[1]),
      .errors(lane_errors[1])
  );

  // Link entries, every pair on every word
  tb_gld_secded_lane #(
      .DataW      (11),
      .Words      (300),
      .PairWords  (300),
      .RandomPairs(0)
  ) u_lane_11 (
      .clk   (clk),
      .done  (lane_done[2]),
      .errors(lane_errors[2])
  );

  // Returned pages, every word and every pair
  tb_gld_secded_lane #(
      .DataW      (9),
      .Words      (512),
      .PairWords  (512),
      .RandomPairs(0)
  ) u_lane_9 (
      .clk   (clk),
      .done  (lane_done[3]),
      .errors(lane_errors[3])
  );

endmodule

// One width: flips applied to the encoded word, the decoder checked against the flips
module tb_gld_secded_lane #(
    parameter int unsigned DataW = 64,
    parameter int unsigned Words = 100,
    parameter int unsigned PairWords = 4,
    parameter int unsigned RandomPairs = 16
) (
    input  logic        clk,
    output logic        done,
    output int unsigned errors
);

  localparam int unsigned CheckW = gld_pkg::secded_check_w(DataW);
  localparam int unsigned CodeW = DataW + CheckW;
  localparam int unsigned ErrorsShown = 10;
  localparam int unsigned LinearityTrials = 50;

  // A lane whose word count covers every value takes the values in turn. The others start with
  // four patterns and go on with random words.
  localparam int unsigned Sweep = (DataW < 16 && Words >= (32'd1 << DataW)) ? 1 : 0;
  localparam int unsigned DirectedWords = 4;

  typedef logic [DataW-1:0] word_t;
  typedef logic [CheckW-1:0] check_t;
  typedef logic [CodeW-1:0] mask_t;

  typedef enum int unsigned {
    ExpectClean,
    ExpectSingle,
    ExpectDouble
  } expect_e;

  if (DataW > 160) begin : gen_width_check
    $fatal(1, "tb_gld_secded_lane: random words are 160 bits wide at most");
  end

  word_t data = '0;
  check_t check;
  mask_t flip = '0;
  logic zero_codeword = 1'b0;
  word_t received_data;
  check_t received_check;
  word_t data_out;
  logic single_error;
  logic double_error;

  int unsigned clean_checks = 0;
  int unsigned single_checks = 0;
  int unsigned double_checks = 0;

  gld_secded_enc #(
      .DataW(DataW)
  ) u_enc (
      .data (data),
      .check(check)
  );

  // The zero codeword goes to the decoder as constants, apart from the encoder
  assign {received_check, received_data} = zero_codeword ? '0 : {check, data} ^ flip;

  gld_secded_dec #(
      .DataW(DataW)
  ) u_dec (
      .data        (received_data),
      .check       (received_check),
      .data_out    (data_out),
      .single_error(single_error),
      .double_error(double_error)
  );

  gld_secded_props #(
      .DataW(DataW)
  ) u_props (
      .clk         (clk),
      .data        (data),
      .check       (check),
      .flip        (flip),
      .data_out    (data_out),
      .single_error(single_error),
      .double_error(double_error)
  );

  function automatic word_t random_word();
    return word_t'({$urandom, $urandom, $urandom, $urandom, $urandom});
  endfunction

  function automatic word_t word_value(int unsigned index);
    if (Sweep != 0) begin
      return word_t'(index);
    end
    case (index)
      0: return '0;
      1: return '1;
      2: return word_t'({DataW{2'b01}});
      3: return word_t'({DataW{2'b10}});
      default: return random_word();
    endcase
  endfunction

  function automatic mask_t position_mask(int unsigned position);
    return mask_t'(1) << position;
  endfunction

  task automatic report(input string what, input word_t value, input mask_t mask);
    errors++;
    if (errors <= ErrorsShown) begin
      $error("%0d bits: %s, data %h flips %h: data_out %h single %b double %b", DataW, what, value,
             mask, data_out, single_error, double_error);
    end
  endtask

  // Drive between edges and check what the decoder shows at the next edge
  task automatic apply(input word_t value, input mask_t mask, input expect_e expected);
    @(negedge clk);
    data = value;
    flip = mask;
    @(posedge clk);
    case (expected)
      ExpectClean: begin
        clean_checks++;
        if (single_error || double_error || data_out != value) begin
          report("no flip not clean", value, mask);
        end
      end
      ExpectSingle: begin
        single_checks++;
        if (!single_error || double_error || data_out != value) begin
          report("single flip not corrected", value, mask);
        end
      end
      default: begin
        double_checks++;
        if (!double_error || single_error) begin
          report("double flip not flagged", value, mask);
        end
      end
    endcase
  endtask

  task automatic all_pairs(input word_t value);
    for (int unsigned first = 0; first < CodeW; first++) begin
      for (int unsigned second = first + 1; second < CodeW; second++) begin
        apply(value, position_mask(first) | position_mask(second), ExpectDouble);
      end
    end
  endtask

  task automatic random_pairs(input word_t value);
    int unsigned first;
    int unsigned second;
    for (int unsigned pair = 0; pair < RandomPairs; pair++) begin
      first  = $urandom_range(CodeW - 1);
      second = $urandom_range(CodeW - 2);
      if (second >= first) begin
        second++;
      end
      apply(value, position_mask(first) | position_mask(second), ExpectDouble);
    end
  endtask

  // The code is linear with no inversion
  task automatic linearity();
    word_t  first;
    word_t  second;
    check_t first_check;
    check_t second_check;
    for (int unsigned trial = 0; trial < LinearityTrials; trial++) begin
      first  = random_word();
      second = random_word();
      apply(first, '0, ExpectClean);
      first_check = check;
      apply(second, '0, ExpectClean);
      second_check = check;
      apply(first ^ second, '0, ExpectClean);
      if (check != (first_check ^ second_check)) begin
        report("check bits not linear", first ^ second, '0);
      end
    end
  endtask

  initial begin
    word_t value;
    done   = 1'b0;
    errors = 0;

    // All-zero codeword, from the encoder and as constants
    apply('0, '0, ExpectClean);
    if (check != '0) begin
      report("zero word with non-zero check bits", '0, '0);
    end
    zero_codeword = 1'b1;
    apply('0, '0, ExpectClean);
    zero_codeword = 1'b0;

    // Every single flip, and pairs
    for (int unsigned index = 0; index < Words; index++) begin
      value = word_value(index);
      apply(value, '0, ExpectClean);
      for (int unsigned position = 0; position < CodeW; position++) begin
        apply(value, position_mask(position), ExpectSingle);
      end
      if (index < PairWords) begin
        all_pairs(value);
      end else begin
        random_pairs(value);
      end
    end

    linearity();

    $display("%0d bits: %0d clean, %0d single and %0d double checks, %0d errors", DataW,
             clean_checks, single_checks, double_checks, errors);
    if (clean_checks == 0 || single_checks == 0 || double_checks == 0) begin
      report("a kind of check never ran", '0, '0);
    end
    done = 1'b1;
  end

endmodule
