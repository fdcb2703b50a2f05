// Upset reporting of gld_top, one flipped copy in each unit with the block idle
module tb_gld_top_upset;
  import gld_pkg::*;
  import gld_upset_pkg::*;

  localparam logic [11:0] AddrCtrl = 12'h004;
  localparam logic [11:0] AddrStatus = 12'h008;
  localparam logic [11:0] AddrTmrCorrections = 12'h098;
  localparam logic [31:0] CounterClear = 32'h0000_0002;
  localparam int unsigned StatusTmrUpsetBit = 3;

  // A copy that flips between edges k and k+1 shows in the read that completes on edge k+4
  localparam int unsigned ReadEdges = 4;
  localparam int unsigned ReadsPerFlip = 3;

  typedef struct {
    string       name;
    string       path;
    int unsigned bit_index;
    int unsigned late_edges;
  } unit_case_t;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic [NumChips-1:0][LinkW-1:0] link_data = '0;
  logic [NumChips-1:0] link_valid = '0;
  logic [NumChips-1:0] resync_req;
  logic l1a_valid = 1'b0;
  logic [L1IdW-1:0] l1a_id = '0;
  logic [BcidW-1:0] l1a_bcid = '0;
  logic busy;
  logic [UpW-1:0] up_data;
  logic up_valid;
  logic up_ready = 1'b1;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [ApbAddrW-1:0] paddr = '0;
  logic [ApbDataW-1:0] pwdata = '0;
  logic [ApbDataW/8-1:0] pstrb = '0;
  logic [ApbDataW-1:0] prdata;
  logic pready;
  logic pslverr;

  int unsigned edges = 0;
  int unsigned max_cycles = 20000;
  int unsigned errors = 0;
  bit ports_checked = 1'b0;

  always #6.25ns clk = ~clk;

  // Edge count and watchdog
  always @(posedge clk) begin
    edges++;
    if (edges >= max_cycles) begin
      $fatal(1, "WATCHDOG: no finish after %0d cycles", max_cycles);
    end
  end

  gld_top u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .link_data (link_data),
      .link_valid(link_valid),
      .resync_req(resync_req),
      .l1a_valid (l1a_valid),
      .l1a_id    (l1a_id),
      .l1a_bcid  (l1a_bcid),
      .busy      (busy),
      .up_data   (up_data),
      .up_valid  (up_valid),
      .up_ready  (up_ready),
      .psel      (psel),
      .penable   (penable),
      .pwrite    (pwrite),
      .paddr     (paddr),
      .pwdata    (pwdata),
      .pstrb     (pstrb),
      .prdata    (prdata),
      .pready    (pready),
      .pslverr   (pslverr)
  );

  // With no trigger, link word or status period nothing may leave the block, upsets or not
  always @(negedge clk) begin
    if (ports_checked && (up_valid !== 1'b0 || busy !== 1'b0)) begin
      fail($sformatf("up_valid %b and busy %b in an idle block", up_valid, busy));
    end
  end

  // One register of each unit, and both stages of one reset synchronizer chain. A first-stage
  // flop reaches the compared stage one edge later.
  unit_case_t cases[$] = '{
      '{"link front end 0", "u_dut.g_chip[0].u_frontend.u_tmr_block", 0, 0},
      '{"link front end 1", "u_dut.g_chip[1].u_frontend.u_tmr_block", 0, 0},
      '{"link front end 2", "u_dut.g_chip[2].u_frontend.u_tmr_block", 0, 0},
      '{"link front end 3", "u_dut.g_chip[3].u_frontend.u_tmr_block", 0, 0},
      '{"parser 0", "u_dut.g_chip[0].u_parser.u_cmd_fifo.u_tmr_control", 0, 0},
      '{"parser 1", "u_dut.g_chip[1].u_parser.u_cmd_fifo.u_tmr_control", 0, 0},
      '{"parser 2", "u_dut.g_chip[2].u_parser.u_cmd_fifo.u_tmr_control", 0, 0},
      '{"parser 3", "u_dut.g_chip[3].u_parser.u_cmd_fifo.u_tmr_control", 0, 0},
      '{"hit filter 0", "u_dut.g_chip[0].u_filter.u_tmr_binding", 0, 0},
      '{"hit filter 1", "u_dut.g_chip[1].u_filter.u_tmr_binding", 0, 0},
      '{"hit filter 2", "u_dut.g_chip[2].u_filter.u_tmr_binding", 0, 0},
      '{"hit filter 3", "u_dut.g_chip[3].u_filter.u_tmr_binding", 0, 0},
      '{"event core", "u_dut.u_event_core.u_table.u_ring.u_tmr_tail", 0, 0},
      '{"event core release pointer 1", "u_dut.u_event_core.u_table.u_release.g_pointer[1].u_tmr_pointer", 0, 0},
      '{"fragment writer 0 token input", "u_dut.u_frag_buffer.gen_writer[0].u_writer.u_intake.u_tmr_valid", 0, 0},
      '{"fragment buffer reader 0", "u_dut.u_frag_buffer.gen_reader[0].u_reader.u_prefetch.u_tmr_control", 0, 0},
      '{"fragment buffer reader 1", "u_dut.u_frag_buffer.gen_reader[1].u_reader.u_prefetch.u_tmr_control", 0, 0},
      '{"uplink 0", "u_dut.u_uplink_sched.g_uplink[0].u_payload_queue.u_tmr_control", 0, 0},
      '{"uplink 1", "u_dut.u_uplink_sched.g_uplink[1].u_payload_queue.u_tmr_control", 0, 0},
      '{"trigger throttle", "u_dut.u_throttle.u_tmr_busy", 0, 0},
      '{"registers", "u_dut.u_regs.u_control.u_tmr_ctrl", 0, 0},
      '{"trigger input", "u_dut.u_glue.u_tmr_trigger", 0, 0},
      '{"reset chain second stage", "u_dut.u_glue.u_reset_sync", 1, 0},
      '{"reset chain first stage", "u_dut.u_glue.u_reset_sync", 0, 1}
  };

  task automatic fail(input string what);
    $error("edge %0d: %s", edges, what);
    errors++;
  endtask

  // One APB transfer, driven on the falling edge, with the edge on which it completed
  task automatic apb(input logic write, input logic [11:0] address, input logic [31:0] data,
                     output logic [31:0] read_data, output int unsigned done_edge);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = ApbAddrW'(address);
    pwdata = data;
    pstrb = write ? '1 : '0;
    @(negedge clk);
    penable = 1'b1;
    #5.25ns;
    while (pready !== 1'b1) begin
      @(negedge clk);
      #5.25ns;
    end
    read_data = prdata;
    done_edge = edges + 1;
    if (pslverr !== 1'b0) begin
      fail($sformatf("pslverr on 0x%03h", address));
    end
    @(posedge clk);
    #1ns;
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic read(input logic [11:0] address, output logic [31:0] value);
    int unsigned done_edge;
    apb(1'b0, address, '0, value, done_edge);
  endtask

  task automatic find(input string path, output gld_upset_target target);
    gld_upset_target found[$];
    upset_find({"*.", path}, found);
    if (found.size() != 1) begin
      $fatal(1, "%0d protected registers match %s", found.size(), path);
    end
    target = found[0];
  endtask

  // Flips right after an edge and checks that the copies differ, so that no case can pass
  // without its upset
  task automatic flip_now(input gld_upset_target targets[$], input int unsigned copy,
                          input int unsigned bit_index[$], output int unsigned flip_edge);
    @(posedge clk);
    #1ns;
    flip_edge = edges;
    foreach (targets[i]) begin
      targets[i].flip(copy, bit_index[i]);
    end
    #0.1ns;
    foreach (targets[i]) begin
      targets[i].probe();
    end
    #0.1ns;
    foreach (targets[i]) begin
      if (targets[i].agree) begin
        fail($sformatf("%s: copies agree after the flip", targets[i].path));
      end
    end
  endtask

  // Reads of TMR_CORRECTIONS back to back after a flip, starting one edge late or not, so that
  // reads complete both on the first edge that must show the count and on the one before it
  task automatic check_count(input string name, input int unsigned flip_edge,
                             input int unsigned late_edges, input int unsigned base,
                             input bit delayed);
    logic [31:0] value;
    int unsigned done_edge;
    int unsigned shown_from;
    shown_from = flip_edge + ReadEdges + late_edges;
    if (delayed) begin
      @(posedge clk);
    end
    repeat (ReadsPerFlip) begin
      apb(1'b0, AddrTmrCorrections, '0, value, done_edge);
      if (value != base + (done_edge >= shown_from ? 1 : 0)) begin
        fail($sformatf(
             "%s: TMR_CORRECTIONS %0d on edge %0d after a flip on edge %0d, expected %0d",
             name,
             value,
             done_edge,
             flip_edge,
             base + (done_edge >= shown_from ? 1 : 0)
             ));
      end
    end
  endtask

  initial begin
    gld_upset_target targets[$];
    gld_upset_target all_registers[$];
    int unsigned all_bits[$];
    logic [31:0] value;
    logic [31:0] status;
    int unsigned base;
    int unsigned flip_edge;
    int unsigned flips = 0;
    int unsigned register_flips = 0;

    if (!$value$plusargs("max_cycles=%d", max_cycles)) begin
      max_cycles = 20000;
    end

    // Falling reset edge after time zero, so every flop sees it
    #1ns rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (8) @(negedge clk);
    ports_checked = 1'b1;
    $display("%0d protected registers and reset synchronizers registered", upset_targets.size());

    read(AddrTmrCorrections, value);
    read(AddrStatus, status);
    if (value != 0 || status[StatusTmrUpsetBit]) begin
      fail($sformatf(
           "TMR_CORRECTIONS %0d and TMR_UPSET %b before any upset", value, status[StatusTmrUpsetBit]
           ));
    end
    base = 0;

    // Each unit, each copy, with reads on both sides of the count
    foreach (cases[k]) begin
      gld_upset_target target;
      find(cases[k].path, target);
      for (int unsigned copy = 0; copy < 3; copy++) begin
        for (int unsigned delayed = 0; delayed < 2; delayed++) begin
          flip_now('{target}, copy, '{cases[k].bit_index}, flip_edge);
          check_count(cases[k].name, flip_edge, cases[k].late_edges, base, delayed);
          base++;
          flips++;
        end
      end
      if (cases[k].late_edges == 0) begin
        all_registers.push_back(target);
        all_bits.push_back(cases[k].bit_index);
      end
    end
    read(AddrStatus, status);
    if (!status[StatusTmrUpsetBit]) begin
      fail("STATUS.TMR_UPSET clear after upsets");
    end

    // Every protected register and both stages of every reset chain, one copy each, so that
    // no mismatch flag is left out of its unit's report. The read completes on edge k+5.
    foreach (upset_targets[i]) begin
      int unsigned stages;
      stages = upset_targets[i].kind == KindResetSync ? 2 : 1;
      for (int unsigned stage = 0; stage < stages; stage++) begin
        int unsigned bit_index;
        bit_index = upset_targets[i].kind == KindResetSync ? stage :
            $urandom_range(upset_targets[i].width - 1);
        flip_now('{upset_targets[i]}, i % 3, '{bit_index}, flip_edge);
        repeat (3) @(posedge clk);
        read(AddrTmrCorrections, value);
        if (value != base + 1) begin
          fail($sformatf(
               "%s copy %0d bit %0d: TMR_CORRECTIONS %0d, expected %0d",
               upset_targets[i].path,
               i % 3,
               bit_index,
               value,
               base + 1
               ));
        end
        base = value;
        flips++;
        register_flips++;
      end
    end

    // Upsets in every unit on one edge count once
    flip_now(all_registers, 1, all_bits, flip_edge);
    check_count("every unit at once", flip_edge, 0, base, 1'b0);
    base++;
    flips++;

    // The counter clear takes both the count and the flag
    apb(1'b1, AddrCtrl, CounterClear, value, flip_edge);
    read(AddrTmrCorrections, value);
    read(AddrStatus, status);
    if (value != 0 || status[StatusTmrUpsetBit]) begin
      fail($sformatf(
           "TMR_CORRECTIONS %0d and TMR_UPSET %b after COUNTER_CLEAR",
           value,
           status[StatusTmrUpsetBit]
           ));
    end

    $display("%0d units, %0d flips, %0d of them one in each protected register or stage",
             cases.size(), flips, register_flips);
    if (register_flips < upset_targets.size()) begin
      fail($sformatf("%0d flips for %0d protected registers", register_flips, upset_targets.size()
           ));
    end
    if (errors != 0) begin
      $fatal(1, "%0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
