// TMR register unit test, random loads and holds with upsets injected into the copies
module tb_gld_tmr_reg;

  localparam int unsigned CyclesPerLane = 20000;
  localparam int unsigned LaneCount = 3;

  typedef enum logic [2:0] {
    ModeOff   = 3'd0,
    ModeRun   = 3'd1,
    ModeDrain = 3'd2,
    ModeFault = 3'd5
  } mode_e;

  typedef struct packed {
    mode_e      mode;
    logic [4:0] count;
    logic       enable;
  } control_t;

  localparam logic [36:0] WordReset = 37'h15_a5c3_0f0f;
  localparam control_t ControlReset = '{mode: ModeRun, count: 5'd17, enable: 1'b1};

  logic clk = 1'b0;
  int unsigned cycle = 0;
  int unsigned max_cycles = 40000;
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
      max_cycles = 40000;
    end
    wait (lane_done == '1);
    if (lane_errors.sum() != 0) begin
      $fatal(1, "%0d errors", lane_errors.sum());
    end
    $display("TEST PASSED");
    $finish;
  end

  tb_gld_tmr_reg_lane #(
      .T     (logic),
      .CYCLES(CyclesPerLane),
      .NAME  ("bit"),
      .STREAM(0)
  ) u_lane_bit (
      .clk   (clk),
      .done  (lane_done[0]),
      .errors(lane_errors[0])
  );

  tb_gld_tmr_reg_lane #(
      .T          (logic [36:0]),
      .RESET_VALUE(WordReset),
      .CYCLES     (CyclesPerLane),
      .NAME       ("word"),
      .STREAM     (1)
  ) u_lane_word (
      .clk   (clk),
      .done  (lane_done[1]),
      .errors(lane_errors[1])
  );

  tb_gld_tmr_reg_lane #(
      .T          (control_t),
      .RESET_VALUE(ControlReset),
      .CYCLES     (CyclesPerLane),
      .NAME       ("control"),
      .STREAM     (2)
  ) u_lane_control (
      .clk   (clk),
      .done  (lane_done[2]),
      .errors(lane_errors[2])
  );

endmodule

// One register type with its own reset, golden model and upsets
module tb_gld_tmr_reg_lane #(
    parameter type T = logic,
    parameter T RESET_VALUE = T'(0),
    parameter int unsigned CYCLES = 1000,
    parameter string NAME = "lane",
    parameter int unsigned STREAM = 0
) (
    input  logic        clk,
    output logic        done,
    output int unsigned errors
);

  localparam int unsigned Width = $bits(T);
  localparam int unsigned Copies = 3;
  localparam int unsigned UpsetPercent = 30;
  localparam int unsigned ResetOdds = 100;

  typedef logic [Width-1:0] word_t;

  typedef enum int unsigned {
    UpsetHold,
    UpsetLoad,
    UpsetDouble,
    UpsetInReset,
    UpsetBeforeRelease,
    UpsetBeforeReset,
    UpsetKinds
  } upset_e;

  if (Width > 64) begin : gen_width_check
    $fatal(1, "tb_gld_tmr_reg_lane: random words are 64 bits wide at most");
  end

  logic        rst_n = 1'b1;
  logic        load = 1'b0;
  T            next = RESET_VALUE;
  T            value;
  logic        mismatch;
  T            expected;
  logic        pending = 1'b0;
  int unsigned edges = 0;
  int unsigned upsets             [UpsetKinds];

  gld_tmr_reg #(
      .T          (T),
      .RESET_VALUE(RESET_VALUE)
  ) u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (load),
      .next    (next),
      .value   (value),
      .mismatch(mismatch)
  );

  // Golden model
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected <= RESET_VALUE;
    end else if (load) begin
      expected <= next;
    end
  end

  function automatic word_t random_word();
    return word_t'({$urandom, $urandom});
  endfunction

  task automatic fail(input string where, input string what);
    $error("%s, edge %0d, %s: %s", NAME, edges, where, what);
    errors++;
  endtask

  // value follows the model, and mismatch shows exactly an upset not yet rewritten
  task automatic check_outputs(input string where);
    if (value !== expected) begin
      fail(where, $sformatf("value %h, expected %h", value, expected));
    end
    if (mismatch !== pending) begin
      fail(where, $sformatf("mismatch %b, expected %b", mismatch, pending));
    end
  endtask

  task automatic check_copies(input string where);
    for (int unsigned k = 0; k < Copies; k++) begin
      if (u_dut.copies[k] !== expected) begin
        fail(where, $sformatf("copy %0d %h, expected %h", k, u_dut.copies[k], expected));
      end
    end
  endtask

  task automatic flip(input int unsigned copy, input int unsigned bit_index);
    u_dut.copies[copy] = T'(word_t'(u_dut.copies[copy]) ^ (word_t'(1) << bit_index));
  endtask

  // One bit of one copy, or for a double upset two bits of two copies
  task automatic upset(input upset_e kind);
    int unsigned copy;
    int unsigned bit_index;
    copy = $urandom_range(Copies - 1);
    bit_index = $urandom_range(Width - 1);
    flip(copy, bit_index);
    if (kind == UpsetDouble) begin
      copy = (copy + 1 + $urandom_range(1)) % Copies;
      bit_index = (bit_index + 1 + $urandom_range(Width - 2)) % Width;
      flip(copy, bit_index);
    end
    pending = 1'b1;
    upsets[kind]++;
  endtask

  initial begin
    int unsigned reset_edges_left;
    logic release_now;
    logic assert_now;
    logic upset_done;
    upset_e kind_name;

    // The simulator may start every lane from one seed
    process::self().srandom($urandom + STREAM);
    done   = 1'b0;
    errors = 0;
    for (int unsigned kind = 0; kind < UpsetKinds; kind++) begin
      upsets[kind] = 0;
    end

    // Falling reset edge after time zero, so every flop sees it
    #1ns rst_n = 1'b0;
    reset_edges_left = 3;
    #1ns;
    check_copies("after the first reset");
    check_outputs("after the first reset");

    // Each cycle in steps of 1 ns from the edge, then from the falling edge
    for (edges = 1; edges <= CYCLES; edges++) begin
      @(posedge clk);
      pending = 1'b0;
      #1ns;
      check_copies("after the edge");
      check_outputs("after the edge");

      // Reset release or entry at the coming falling edge
      if (!rst_n) begin
        reset_edges_left--;
      end
      release_now = !rst_n && reset_edges_left == 0;
      assert_now  = rst_n && $urandom_range(ResetOdds - 1) == 0;

      // Early upset, just before reset release or reset entry
      upset_done  = 1'b0;
      #1ns;
      if ((release_now || assert_now) && $urandom_range(1) == 1) begin
        upset(release_now ? UpsetBeforeRelease : UpsetBeforeReset);
        upset_done = 1'b1;
      end
      #1ns;
      check_outputs("after an early upset");

      @(negedge clk);
      load = 1'($urandom_range(1));
      next = T'(random_word());
      if (release_now) begin
        rst_n = 1'b1;
      end
      if (assert_now) begin
        rst_n = 1'b0;
        pending = 1'b0;
        reset_edges_left = 1 + $urandom_range(3);
      end

      // The asynchronous reset rewrites every copy at once
      #1ns;
      if (assert_now) begin
        check_copies("after reset entry");
        check_outputs("after reset entry");
      end

      // Late upset, with the inputs of the coming edge. In simulation the
      // asynchronous reset acts on its falling edge only, so an upset while
      // rst_n is low stays until the next clock edge.
      #1ns;
      if (!upset_done && $urandom_range(99) < UpsetPercent) begin
        if (!rst_n) begin
          upset(UpsetInReset);
        end else if (Width > 1 && $urandom_range(9) == 0) begin
          upset(UpsetDouble);
        end else begin
          upset(load ? UpsetLoad : UpsetHold);
        end
      end
      #1ns;
      check_outputs("after a late upset");
      #2ns;
      check_outputs("before the edge");
    end

    $display("%s: %0d edges, upsets in hold %0d, load %0d, double %0d, reset %0d", NAME, CYCLES,
             upsets[UpsetHold], upsets[UpsetLoad], upsets[UpsetDouble], upsets[UpsetInReset]);
    $display("%s: upsets before reset release %0d, before reset entry %0d", NAME,
             upsets[UpsetBeforeRelease], upsets[UpsetBeforeReset]);
    for (int unsigned kind = 0; kind < UpsetKinds; kind++) begin
      kind_name = upset_e'(kind);
      if (upsets[kind] == 0 && !(kind_name == UpsetDouble && Width == 1)) begin
        fail("at the end", $sformatf("no upset of kind %s", kind_name.name()));
      end
    end
    done = 1'b1;
  end

endmodule
