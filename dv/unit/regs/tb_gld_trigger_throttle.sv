// Trigger throttle unit test: hysteresis at the marks, reclaim hold, walks and random occupancy
module tb_gld_trigger_throttle;
  import gld_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  int unsigned cycle = 0;
  int unsigned max_cycles;
  int unsigned errors = 0;

  always #6.25ns clk = ~clk;

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= max_cycles) begin
      $fatal(1, "WATCHDOG: no finish after %0d cycles", max_cycles);
    end
  end

  gld_cfg_t                   cfg_now = CfgReset;
  logic     [ PageCountW-1:0] used_pages = '0;
  logic     [EntryCountW-1:0] open_entries = '0;
  logic                       reclaim = 1'b0;
  logic                       busy;
  logic                       tmr_mismatch;

  gld_trigger_throttle #(
      .cfg_t(gld_cfg_t)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_now     (cfg_now),
      .used_pages  (used_pages),
      .open_entries(open_entries),
      .reclaim     (reclaim),
      .busy        (busy),
      .tmr_mismatch(tmr_mismatch)
  );

  // Model: rise on the edge after a high mark is reached or reclaim is set, fall on the edge
  // after both are at or below their low marks and reclaim is clear
  logic expected = 1'b1;
  int unsigned rises = 0;
  int unsigned falls = 0;
  int unsigned checks = 0;
  int unsigned flips = 0;
  int unsigned flag_cycles = 0;
  int unsigned reclaim_holds = 0;

  // The throttle's flag is high one cycle for each flipped copy
  always @(posedge clk) begin
    if (rst_n && tmr_mismatch !== 1'b0) begin
      flag_cycles++;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected = 1'b1;
    end else begin
      if (busy !== expected) begin
        $error("cycle %0d: busy %b, expected %b (pages %0d entries %0d)", cycle, busy, expected,
               used_pages, open_entries);
        errors++;
      end
      checks++;
      reclaim_holds += (reclaim && used_pages <= cfg_now.busy_pages_low &&
                        open_entries <= cfg_now.busy_entries_low);
      if (used_pages >= cfg_now.busy_pages_high || open_entries >= cfg_now.busy_entries_high ||
          reclaim) begin
        rises += !expected;
        expected = 1'b1;
      end else if (used_pages <= cfg_now.busy_pages_low &&
                   open_entries <= cfg_now.busy_entries_low) begin
        falls += expected;
        expected = 1'b0;
      end
    end
  end

  // Occupancy steps
  task automatic set_occupancy(input int unsigned pages, input int unsigned entries);
    @(negedge clk);
    used_pages   = PageCountW'(pages);
    open_entries = EntryCountW'(entries);
  endtask

  task automatic expect_busy(input logic value, input string where);
    @(negedge clk);
    if (busy !== value) begin
      $error("%s: busy %b, expected %b", where, busy, value);
      errors++;
    end
  endtask

  // Walk one occupancy across its marks while the other stays low
  task automatic walk_pages();
    int unsigned high = cfg_now.busy_pages_high;
    int unsigned low = cfg_now.busy_pages_low;
    set_occupancy(0, 0);
    expect_busy(1'b0, "pages idle");
    set_occupancy(high - 1, 0);
    expect_busy(1'b0, "pages one below high");
    set_occupancy(high, 0);
    expect_busy(1'b1, "pages at high");
    set_occupancy(low + 1, 0);
    expect_busy(1'b1, "pages one above low");
    set_occupancy(low, 0);
    expect_busy(1'b0, "pages at low");
    set_occupancy(high - 1, 0);
    expect_busy(1'b0, "pages back below high");
  endtask

  task automatic walk_entries();
    int unsigned high = cfg_now.busy_entries_high;
    int unsigned low = cfg_now.busy_entries_low;
    set_occupancy(0, high - 1);
    expect_busy(1'b0, "entries one below high");
    set_occupancy(0, high);
    expect_busy(1'b1, "entries at high");
    set_occupancy(0, low + 1);
    expect_busy(1'b1, "entries one above low");
    set_occupancy(cfg_now.busy_pages_low + 1, low);
    expect_busy(1'b1, "entries at low, pages above low");
    set_occupancy(cfg_now.busy_pages_low, low);
    expect_busy(1'b0, "both at low");
  endtask

  // One copy of busy flipped while the marks hold it: busy holds, and the copy is repaired on
  // the next edge
  task automatic flip_busy_copy(input int unsigned copy);
    logic held;
    @(negedge clk);
    held = busy;
    u_dut.u_tmr_busy.copies[copy] <= !u_dut.u_tmr_busy.copies[copy];
    flips++;
    #1ns;
    if (busy !== held || u_dut.u_tmr_busy.mismatch !== 1'b1) begin
      $error("flipped busy copy %0d: busy %b mismatch %b, expected %b and 1", copy, busy,
             u_dut.u_tmr_busy.mismatch, held);
      errors++;
    end
    @(posedge clk);
    #1ns;
    if (tmr_mismatch !== 1'b1 || u_dut.u_tmr_busy.mismatch !== 1'b0) begin
      $error("flipped busy copy %0d: tmr_mismatch %b and copy mismatch %b after the edge", copy,
             tmr_mismatch, u_dut.u_tmr_busy.mismatch);
      errors++;
    end
  endtask

  // Occupancy between the marks, so that busy holds either value
  task automatic upset_busy();
    set_occupancy(cfg_now.busy_pages_high, 0);
    expect_busy(1'b1, "pages at high before the flips");
    set_occupancy(cfg_now.busy_pages_low + 1, 0);
    for (int unsigned copy = 0; copy < 3; copy++) begin
      flip_busy_copy(copy);
    end
    set_occupancy(cfg_now.busy_pages_low, 0);
    expect_busy(1'b0, "pages at low before the flips");
    set_occupancy(cfg_now.busy_pages_low + 1, 0);
    for (int unsigned copy = 0; copy < 3; copy++) begin
      flip_busy_copy(copy);
    end
    expect_busy(1'b0, "after the flips");
  endtask

  // Reclaim from idle: busy on the edge after it is set, held while set, and then the marks
  // decide again
  task automatic walk_reclaim();
    set_occupancy(0, 0);
    expect_busy(1'b0, "idle before reclaim");
    reclaim = 1'b1;
    expect_busy(1'b1, "reclaim set");
    repeat (5) expect_busy(1'b1, "reclaim held");
    set_occupancy(cfg_now.busy_pages_low + 1, 0);
    reclaim = 1'b0;
    expect_busy(1'b1, "reclaim cleared, pages above low");
    set_occupancy(cfg_now.busy_pages_low, 0);
    expect_busy(1'b0, "reclaim cleared, pages at low");
  endtask

  initial begin
    if (!$value$plusargs("max_cycles=%d", max_cycles)) begin
      max_cycles = 50000;
    end
    #1ns rst_n = 1'b0;
    repeat (3) @(negedge clk);
    if (busy !== 1'b1) begin
      $error("busy low in reset");
      errors++;
    end
    rst_n = 1'b1;

    // Reset marks, then random legal marks with gaps of at least two
    walk_pages();
    walk_entries();
    walk_reclaim();
    upset_busy();
    repeat (40) begin
      @(negedge clk);
      cfg_now.busy_pages_high = PageCountW'($urandom_range(Pages, 3));
      cfg_now.busy_pages_low = PageCountW'($urandom_range(cfg_now.busy_pages_high - 2, 1));
      cfg_now.busy_entries_high = EntryCountW'($urandom_range(64, 3));
      cfg_now.busy_entries_low = EntryCountW'($urandom_range(cfg_now.busy_entries_high - 2, 1));
      walk_pages();
      walk_entries();
    end

    // Random occupancy, equal marks included, and a reset in mid-run
    repeat (4000) begin
      @(negedge clk);
      if ($urandom_range(99) == 0) begin
        cfg_now.busy_pages_high = PageCountW'($urandom_range(Pages));
        cfg_now.busy_pages_low = PageCountW'($urandom_range(cfg_now.busy_pages_high));
        cfg_now.busy_entries_high = EntryCountW'($urandom_range(64));
        cfg_now.busy_entries_low = EntryCountW'($urandom_range(cfg_now.busy_entries_high));
      end
      if ($urandom_range(49) == 0) begin
        reclaim = !reclaim;
      end
      used_pages   = PageCountW'($urandom_range(cfg_now.busy_pages_high + 2));
      open_entries = EntryCountW'($urandom_range(cfg_now.busy_entries_high + 2));
      if (cycle == 3000) begin
        rst_n = 1'b0;
        @(negedge clk);
        if (busy !== 1'b1) begin
          $error("busy low in reset");
          errors++;
        end
        rst_n = 1'b1;
      end
    end

    $display("checks %0d, rises %0d, falls %0d, cycles held by reclaim alone %0d", checks, rises,
             falls, reclaim_holds);
    $display("busy copies flipped %0d, cycles with the throttle's flag %0d", flips, flag_cycles);
    if (flag_cycles != flips) begin
      $error("tmr_mismatch high in %0d cycles for %0d flipped copies", flag_cycles, flips);
      errors++;
    end
    if (rises < 100 || falls < 100 || flips != 6 || reclaim_holds < 20) begin
      $error("a planned case never ran");
      errors++;
    end
    if (errors != 0) begin
      $fatal(1, "%0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
