// Reset synchronizer unit test, resets at random times with upsets in every chain and stage
module tb_gld_reset_sync;

  localparam int unsigned Cycles = 20000;
  localparam int unsigned Chains = 3;
  localparam int unsigned Stages = 2;
  localparam int unsigned UpsetPercent = 25;
  localparam int unsigned ResetOdds = 40;
  localparam int unsigned MinimumPerCase = 20;

  typedef enum int unsigned {
    PhaseWorking,
    PhaseReset,
    PhaseRelease,
    Phases
  } phase_e;

  logic clk = 1'b0;
  logic rst_n_in = 1'b1;
  logic rst_n_out;
  logic tmr_mismatch;
  int unsigned cycle = 0;
  int unsigned max_cycles = 40000;
  int unsigned errors = 0;

  always #6.25ns clk = ~clk;

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= max_cycles) begin
      $fatal(1, "WATCHDOG: no finish after %0d cycles", max_cycles);
    end
  end

  gld_reset_sync u_dut (
      .clk         (clk),
      .rst_n_in    (rst_n_in),
      .rst_n_out   (rst_n_out),
      .tmr_mismatch(tmr_mismatch)
  );

  // One chain that no upset touches, which rst_n_out must follow
  logic golden_first;
  logic golden_second;

  always @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      golden_first  <= 1'b0;
      golden_second <= 1'b0;
    end else begin
      golden_first  <= 1'b1;
      golden_second <= golden_first;
    end
  end

  // The three chains with the same upsets as the design
  logic [Chains-1:0] model_first;
  logic [Chains-1:0] model_second;

  always @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      model_first  <= '0;
      model_second <= '0;
    end else begin
      model_first  <= '1;
      model_second <= model_first;
    end
  end

  // Cover points
  int cover_chain;
  int cover_stage;
  int cover_phase;

  covergroup reset_sync_upset_cg;
    chain: coverpoint cover_chain {bins chain[] = {[0 : 2]};}
    stage: coverpoint cover_stage {bins first = {0}; bins second = {1};}
    phase: coverpoint cover_phase {
      bins working = {PhaseWorking}; bins in_reset = {PhaseReset}; bins releasing = {PhaseRelease};
    }
    stage_phase: cross stage, phase;
  endgroup

  reset_sync_upset_cg upset_cover = new();

  int unsigned flips[Stages][Phases];
  int unsigned chain_flips[Chains];
  int unsigned mismatch_cycles = 0;
  int unsigned expected_mismatch_cycles = 0;
  int unsigned resets = 0;
  int unsigned late_mismatches = 0;

  task automatic fail(input string what);
    $error("cycle %0d: %s", cycle, what);
    errors++;
  endtask

  task automatic check(input string where);
    logic mismatch_expected;
    mismatch_expected = model_second != '0 && model_second != '1;
    if (rst_n_out !== golden_second) begin
      fail($sformatf("%s: rst_n_out %b, a single chain gives %b", where, rst_n_out, golden_second));
    end
    if (u_dut.first_stage !== model_first || u_dut.second_stage !== model_second) begin
      fail($sformatf(
           "%s: stages %b %b, expected %b %b",
           where,
           u_dut.first_stage,
           u_dut.second_stage,
           model_first,
           model_second
           ));
    end
    if (tmr_mismatch !== mismatch_expected) begin
      fail($sformatf("%s: tmr_mismatch %b, expected %b", where, tmr_mismatch, mismatch_expected));
    end
  endtask

  function automatic phase_e phase_now();
    if (!rst_n_in) begin
      return PhaseReset;
    end
    return golden_second ? PhaseWorking : PhaseRelease;
  endfunction

  // One copy of one stage. The writes are nonblocking because the design writes the stages
  // with nonblocking ones, and they land in the current time step.
  task automatic flip(input int unsigned chain, input int unsigned stage);
    logic [Chains-1:0] mask;
    phase_e phase;
    mask  = Chains'(1) << chain;
    phase = phase_now();
    if (stage == 0) begin
      u_dut.first_stage <= u_dut.first_stage ^ mask;
      model_first <= model_first ^ mask;
    end else begin
      u_dut.second_stage <= u_dut.second_stage ^ mask;
      model_second <= model_second ^ mask;
    end

    // A second-stage flip is compared at once and a first-stage one after the next edge. In
    // reset that edge clears the stages, so a first-stage flip never shows.
    if (stage == 1 || phase != PhaseReset) begin
      expected_mismatch_cycles++;
    end
    flips[stage][phase]++;
    chain_flips[chain]++;
    cover_chain = int'(chain);
    cover_stage = int'(stage);
    cover_phase = int'(phase);
    upset_cover.sample();
  endtask

  initial begin
    int unsigned reset_edges_left;
    int unsigned quiet_edges;
    logic mismatch_seen;

    if (!$value$plusargs("max_cycles=%d", max_cycles)) begin
      max_cycles = 40000;
    end
    foreach (flips[s, p]) begin
      flips[s][p] = 0;
    end
    foreach (chain_flips[c]) begin
      chain_flips[c] = 0;
    end

    // Falling reset edge after time zero, so every flop sees it
    #1ns rst_n_in = 1'b0;
    reset_edges_left = 3;
    quiet_edges = 0;
    #1ns;
    check("after the first reset");

    repeat (Cycles) begin
      @(posedge clk);
      #1ns;
      check("after the edge");

      // Each flip stays alone until its mismatch has passed
      if (quiet_edges != 0) begin
        quiet_edges--;
      end
      #2ns;
      if (quiet_edges == 0 && $urandom_range(99) < UpsetPercent) begin
        flip($urandom_range(Chains - 1), $urandom_range(Stages - 1));
        quiet_edges = 2;
      end
      #1ns;
      check("after an upset");

      // Reset entry or release on the falling edge, never while a flip may still show, so
      // that every flip out of reset shows for one whole cycle
      @(negedge clk);
      if (quiet_edges == 0 && !rst_n_in) begin
        reset_edges_left--;
        if (reset_edges_left == 0) begin
          rst_n_in = 1'b1;
        end
      end else if (quiet_edges == 0 && $urandom_range(ResetOdds - 1) == 0) begin
        rst_n_in = 1'b0;
        reset_edges_left = 1 + $urandom_range(3);
        resets++;
      end
      #1ns;
      check("after the falling edge");

      // Mismatch as seen at the end of the cycle
      #4ns;
      mismatch_seen = tmr_mismatch;
      mismatch_cycles += mismatch_seen;
    end

    // Every flip that shows shows for exactly one cycle, and never moves rst_n_out
    $display("resets %0d, flips per chain %0d %0d %0d", resets, chain_flips[0], chain_flips[1],
             chain_flips[2]);
    $display("first stage: working %0d, in reset %0d, releasing %0d", flips[0][PhaseWorking],
             flips[0][PhaseReset], flips[0][PhaseRelease]);
    $display("second stage: working %0d, in reset %0d, releasing %0d", flips[1][PhaseWorking],
             flips[1][PhaseReset], flips[1][PhaseRelease]);
    $display("cycles with tmr_mismatch %0d, expected %0d", mismatch_cycles,
             expected_mismatch_cycles);
    if (mismatch_cycles != expected_mismatch_cycles) begin
      fail($sformatf(
           "tmr_mismatch high in %0d cycles for %0d flips that show",
           mismatch_cycles,
           expected_mismatch_cycles
           ));
    end
    foreach (flips[s, p]) begin
      if (flips[s][p] < MinimumPerCase) begin
        fail($sformatf(
             "stage %0d, phase %0d: %0d flips, at least %0d planned",
             s + 1,
             p,
             flips[s][p],
             MinimumPerCase
             ));
      end
    end
    if (errors != 0) begin
      $fatal(1, "%0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
