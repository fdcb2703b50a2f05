// Upset injection into the copies of protected registers
package gld_upset_pkg;

  localparam int KindRegister = 0;
  localparam int KindResetSync = 1;

  // Injection modes of one cycle
  localparam int ModeWorking = 0;
  localparam int ModeReset = 1;
  localparam int ModeHold = 2;

  // Edges from a changed copy to the counter's increment
  localparam int CountDelay = 3;

  // Widest voted value that a probe returns
  localparam int ProbeWidth = 512;

  // One protected register or reset synchronizer. A register has `width`
  // bits in three copies, the reset synchronizer two bits (first and second
  // stage) in three chains. The bound access module does the flips and
  // answers the probes, because a class method that names the design by a
  // hierarchical path reaches one instance only under Verilator.
  class gld_upset_target;
    string path;
    int    kind;
    int    index;
    int    width;

    int    copy;
    int    bit_index;
    event  flip_request;
    event  probe_request;
    bit    agree = 1;
    bit    nonzero;
    bit [ProbeWidth-1:0] value;

    function new(int width, int kind);
      this.width = width;
      this.kind = kind;
    endfunction

    function void flip(int copy, int bit_index);
      this.copy = copy;
      this.bit_index = bit_index;
      -> flip_request;
    endfunction

    // The answer is there once the caller has let the time step go on
    function void probe();
      -> probe_request;
    endfunction

    // Edges after the flip until the copies agree again. A first-stage upset
    // of a reset chain moves into the second stage on the next edge.
    function int repair_edges(int bit_index);
      return kind == KindResetSync && bit_index == 0 ? 2 : 1;
    endfunction

    // Edges after the flip until the copies that the mismatch flag compares differ
    function int flag_delay(int bit_index);
      return kind == KindResetSync && bit_index == 0 ? 1 : 0;
    endfunction
  endclass

  gld_upset_target upset_targets[$];

  function automatic void upset_register(gld_upset_target target, string where);
    // Cut the access module's own name off the path
    int cut = where.len();
    for (int i = 0; i + 15 <= where.len(); i++)
      if (where.substr(i, i + 14) == ".u_upset_access") begin
        cut = i;
        break;
      end
    target.path = where.substr(0, cut - 1);
    target.index = upset_targets.size();
    upset_targets.push_back(target);
  endfunction

  // A pattern with * or ? is a glob over the whole path, any other pattern
  // matches as a substring
  function automatic bit glob_match(string pattern, string text);
    bit wild = 0;
    int p = 0, t = 0, star = -1, mark = 0;
    if (pattern == "") return 0;
    for (int i = 0; i < pattern.len(); i++) if (pattern[i] inside {"*", "?"}) wild = 1;
    if (!wild) begin
      for (int i = 0; i + pattern.len() <= text.len(); i++)
        if (text.substr(i, i + pattern.len() - 1) == pattern) return 1;
      return 0;
    end
    while (t < text.len()) begin
      if (p < pattern.len() && (pattern[p] == "?" || pattern[p] == text[t])) begin
        p++;
        t++;
      end else if (p < pattern.len() && pattern[p] == "*") begin
        star = p;
        mark = t;
        p++;
      end else if (star >= 0) begin
        p = star + 1;
        mark++;
        t = mark;
      end else begin
        return 0;
      end
    end
    while (p < pattern.len() && pattern[p] == "*") p++;
    return p == pattern.len();
  endfunction

  function automatic void upset_find(string pattern, ref gld_upset_target found[$]);
    found.delete();
    foreach (upset_targets[i]) if (glob_match(pattern, upset_targets[i].path)) found.push_back(upset_targets[i]);
  endfunction

  typedef struct {
    gld_upset_target target;
    int copy;
    int bit_index;
  } upset_t;

  class gld_upset_injector;
    // Settings
    int every;
    int pair_percent;
    bit in_reset;
    bit hold;
    bit sweep;

    // Per target
    int     hits[];
    longint busy_until[];
    longint cumulative[];
    longint total_bits;

    // Distinct cycles whose mismatch the counter must show, keyed by the
    // edge after which the copies differ
    bit     mismatch_cycles[longint];
    int     ambiguous;
    longint last_flag_edge = -1000;
    int     interval;
    bit     interval_checked;

    longint injected;
    longint injected_counted;
    longint injected_reset;
    longint clears;
    int     checks;
    int     errors;
    upset_t planned[$];
    longint repair_due[$];
    upset_t repair_pending[$];
    upset_t probed[$];

    // Targets that the sweep has still to flip, in random order
    int     sweep_order[$];
    longint sweep_last_edge = -1000;

    // Targets of the second uplink's state, which are in use only while the
    // testbench says so. The sweep flips them only then, and every flip of
    // one in use is counted.
    bit     second_uplink[];
    bit     second_uplink_busy;
    int     hits_in_use[];

    function new();
      void'($value$plusargs("upset_every=%d", every));
      void'($value$plusargs("upset_pairs=%d", pair_percent));
    endfunction

    function void error(string text);
      errors++;
      $display("ERROR: upset: %s", text);
    endfunction

    function bit active();
      return every > 0;
    endfunction

    // The registry is filled at time zero by the bound access modules
    function bit start();
      hits = new[upset_targets.size()];
      hits_in_use = new[upset_targets.size()];
      second_uplink = new[upset_targets.size()];
      busy_until = new[upset_targets.size()];
      cumulative = new[upset_targets.size()];
      total_bits = 0;
      foreach (upset_targets[i]) begin
        total_bits += upset_targets[i].width;
        cumulative[i] = total_bits;
        busy_until[i] = -1000;
      end
      if (upset_targets.size() == 0) begin
        error("no protected register found, so nothing can be injected");
        return 0;
      end
      if (sweep) begin
        foreach (upset_targets[i]) sweep_order.push_back(i);
        sweep_order.shuffle();
      end
      return 1;
    endfunction

    function int count_kind(int kind);
      int n = 0;
      foreach (upset_targets[i]) if (upset_targets[i].kind == kind) n++;
      return n;
    endfunction

    // One bit drawn uniformly over every protected bit
    function gld_upset_target draw_target(output int bit_index);
      longint r = {$urandom, $urandom} % total_bits;
      int low = 0, high = upset_targets.size() - 1;
      while (low < high) begin
        int middle = (low + high) / 2;
        if (cumulative[middle] > r) high = middle;
        else low = middle + 1;
      end
      bit_index = int'(r - (low > 0 ? cumulative[low-1] : 0));
      return upset_targets[low];
    endfunction

    // Chooses this cycle's upsets. A target stays untouched until its copies
    // agree again, because a second upset before that may hit another copy of
    // the same bit, which the vote cannot mask.
    function int plan(longint clock_edge, int mode);
      int wanted;
      planned.delete();
      if (!active() || hold || mode == ModeHold || (mode == ModeReset && !in_reset)) return 0;
      if (sweep) return plan_sweep(clock_edge, mode);
      if ($urandom_range(every - 1) != 0) return 0;
      wanted = $urandom_range(99) < pair_percent ? 2 : 1;
      for (int tries = 0; tries < 8 && planned.size() < wanted; tries++) begin
        upset_t u;
        bit taken = 0;
        u.target = draw_target(u.bit_index);
        u.copy = $urandom_range(2);
        foreach (planned[i]) if (planned[i].target == u.target) taken = 1;
        if (taken || busy_until[u.target.index] > clock_edge) continue;
        planned.push_back(u);
      end
      return planned.size();
    endfunction

    // The sweep flips the targets one at a time, each once, while the block
    // works. Its flips are SweepSpacing edges apart or more, so that every one
    // is counted in a cycle of its own and TMR_CORRECTIONS must equal their
    // number.
    localparam int SweepSpacing = CountDelay + 2;

    function int plan_sweep(longint clock_edge, int mode);
      upset_t u;
      int place = 0;
      if (mode != ModeWorking || sweep_order.size() == 0) return 0;
      if (clock_edge - sweep_last_edge < SweepSpacing || $urandom_range(every - 1) != 0) return 0;
      // A target of the second uplink waits for that uplink to be busy, and
      // the next other target goes first
      if (!second_uplink_busy)
        while (place < sweep_order.size() && second_uplink[sweep_order[place]]) place++;
      if (place == sweep_order.size()) return 0;
      u.target = upset_targets[sweep_order[place]];
      if (busy_until[u.target.index] > clock_edge) return 0;
      u.bit_index = $urandom_range(u.target.width - 1);
      u.copy = $urandom_range(2);
      planned.push_back(u);
      sweep_order.delete(place);
      sweep_last_edge = clock_edge;
      return 1;
    endfunction

    // Marks the targets whose path matches one of the patterns as the second
    // uplink's state and returns how many there are
    function int mark_second_uplink(string patterns[$]);
      int marked = 0;
      foreach (upset_targets[i]) begin
        foreach (patterns[k]) if (glob_match(patterns[k], upset_targets[i].path)) second_uplink[i] = 1;
        marked += second_uplink[i];
      end
      return marked;
    endfunction

    // Flips of the second uplink's state, and a failure where a target of it
    // was never flipped in use when `required` is set
    function void second_uplink_report(bit required);
      int marked = 0, in_use = 0;
      longint flips = 0, flips_in_use = 0;
      foreach (upset_targets[i]) begin
        if (!second_uplink[i]) continue;
        marked++;
        flips += hits[i];
        flips_in_use += hits_in_use[i];
        if (hits_in_use[i] > 0) in_use++;
        else if (required) error($sformatf("%s of the second uplink was never flipped in use", upset_targets[i].path));
      end
      $display("upset: second uplink: %0d targets, %0d flipped in use; %0d flips, %0d of them in use", marked, in_use,
               flips, flips_in_use);
    endfunction

    function bit sweep_done();
      return sweep && sweep_order.size() == 0;
    endfunction

    // Every registered target must have been flipped
    function void sweep_report();
      int flipped = 0;
      foreach (hits[i]) if (hits[i] > 0) flipped++;
      $display("upset: sweep flipped %0d of %0d registered targets (%0d protected registers and %0d reset synchronizers) in %0d upsets",
               flipped, upset_targets.size(), count_kind(KindRegister), count_kind(KindResetSync), injected);
      if (flipped != upset_targets.size())
        error($sformatf("sweep flipped %0d of %0d registered targets", flipped, upset_targets.size()));
      if (clears > 0 || interval > 0)
        error("sweep ran across a counter clear or a reset, so its one cycle per upset cannot be checked");
      else if (mismatch_cycles.num() != injected_counted)
        error($sformatf("sweep: %0d upsets in %0d distinct cycles, expected one cycle each", injected_counted,
                        mismatch_cycles.num()));
    endfunction

    function void apply_planned(longint clock_edge, int mode);
      foreach (planned[i]) apply(planned[i], clock_edge, mode);
      planned.delete();
    endfunction

    // Flips one copy after the edge `clock_edge`
    function void apply(upset_t u, longint clock_edge, int mode);
      int index = u.target.index;
      longint flag_edge = clock_edge + u.target.flag_delay(u.bit_index);
      if (busy_until[index] > clock_edge)
        error($sformatf("%s flipped again before its copies agreed", u.target.path));
      u.target.flip(u.copy, u.bit_index);
      busy_until[index] = clock_edge + u.target.repair_edges(u.bit_index);
      repair_due.push_back(clock_edge + u.target.repair_edges(u.bit_index));
      repair_pending.push_back(u);
      hits[index]++;
      if (second_uplink[index] && second_uplink_busy && mode == ModeWorking) hits_in_use[index]++;
      injected++;
      if (mode == ModeWorking) begin
        mismatch_cycles[flag_edge] = 1;
        injected_counted++;
        if (flag_edge > last_flag_edge) last_flag_edge = flag_edge;
      end else begin
        injected_reset++;
      end
    endfunction

    // After each edge: the copies of every flipped target agree again once
    // repaired. The probes go out on the edge that repairs them, and their
    // answers are read one edge later.
    function void check_repairs(longint clock_edge);
      foreach (probed[i])
        if (!probed[i].target.agree)
          error($sformatf("edge %0d: %s copy %0d bit %0d not repaired", clock_edge - 1, probed[i].target.path,
                          probed[i].copy, probed[i].bit_index));
      probed.delete();
      for (int i = repair_due.size() - 1; i >= 0; i--) begin
        if (repair_due[i] > clock_edge) continue;
        repair_pending[i].target.probe();
        probed.push_back(repair_pending[i]);
        repair_due.delete(i);
        repair_pending.delete(i);
      end
    endfunction

    // A reset clears the counter and starts a new interval
    function void reset_asserted(longint clock_edge);
      if (mismatch_cycles.num() > 0 && !interval_checked)
        $display("upset: interval %0d closed by the reset on edge %0d with %0d cycles unchecked", interval, clock_edge,
                 mismatch_cycles.num());
      mismatch_cycles.delete();
      ambiguous = 0;
      interval++;
      interval_checked = 0;
    endfunction

    // COUNTER_CLEAR on edge `clock_edge`. An increment on that edge is lost,
    // so an upset counted within one edge of it may or may not remain.
    function void counter_cleared(longint clock_edge);
      longint keys[$];
      clears++;
      ambiguous = 0;
      foreach (mismatch_cycles[m]) keys.push_back(m);
      foreach (keys[i]) begin
        longint counted_at = keys[i] + CountDelay;
        if (counted_at <= clock_edge + 1) mismatch_cycles.delete(keys[i]);
        if (counted_at >= clock_edge - 1 && counted_at <= clock_edge + 1) ambiguous++;
      end
      if (ambiguous > 0)
        $display("upset: COUNTER_CLEAR on edge %0d met %0d counted upsets, the next check allows them", clock_edge,
                 ambiguous);
    endfunction

    // The edge after which the counter holds every upset so far
    function longint settled_edge();
      return last_flag_edge + CountDelay + 1;
    endfunction

    // Counter and STATUS.TMR_UPSET against the upsets of this interval
    function void check(int unsigned counter, bit status_upset, longint clock_edge, string where);
      int unsigned low = mismatch_cycles.num();
      int unsigned high = low + ambiguous;
      checks++;
      interval_checked = 1;
      $display("upset: %s, edge %0d: TMR_CORRECTIONS %0d, STATUS.TMR_UPSET %0d, expected %0d%s", where, clock_edge,
               counter, status_upset, low, ambiguous > 0 ? $sformatf(" to %0d", high) : "");
      if (counter < low || counter > high)
        error($sformatf("%s: TMR_CORRECTIONS is %0d, expected %0d%s", where, counter, low,
                        ambiguous > 0 ? $sformatf(" to %0d", high) : ""));
      if (low > 0 && !status_upset) error($sformatf("%s: STATUS.TMR_UPSET clear with %0d upsets counted", where, low));
      if (high == 0 && status_upset) error($sformatf("%s: STATUS.TMR_UPSET set with no upset", where));
    endfunction

    function void report();
      int hit_targets = 0, hit_sync = 0;
      longint sync_bits = 0;
      foreach (upset_targets[i]) begin
        if (hits[i] > 0) hit_targets++;
        if (upset_targets[i].kind == KindResetSync) begin
          sync_bits += upset_targets[i].width;
          if (hits[i] > 0) hit_sync++;
        end
      end
      $display("upset: %0d injected, %0d counted, %0d in reset; %0d checks, %0d counter clears", injected,
               injected_counted, injected_reset, checks, clears);
      $display("upset: %0d of %0d protected registers hit, %0d of %0d reset synchronizers; %0d protected bits, %0d in reset synchronizers",
               hit_targets - hit_sync, upset_targets.size() - count_kind(KindResetSync), hit_sync,
               count_kind(KindResetSync), total_bits, sync_bits);
    endfunction

    // Registers, bits and hits per unit of the block
    function void report_units(int depth = 3);
      int registers[string], hit[string];
      longint bits[string], flips[string];
      foreach (upset_targets[i]) begin
        string unit = scope_of(upset_targets[i].path, depth);
        registers[unit]++;
        bits[unit] += upset_targets[i].width;
        flips[unit] += hits[i];
        if (hits[i] > 0) hit[unit]++;
      end
      foreach (registers[unit])
        $display("upset:   %s: %0d registers, %0d bits, %0d registers hit by %0d upsets", unit, registers[unit],
                 bits[unit], hit.exists(unit) ? hit[unit] : 0, flips[unit]);
    endfunction

    static function string scope_of(string path, int depth);
      int dots = 0;
      for (int i = 0; i < path.len(); i++) begin
        if (path[i] == ".") dots++;
        if (dots == depth) return path.substr(0, i - 1);
      end
      return path;
    endfunction
  endclass

endpackage
