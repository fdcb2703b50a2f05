// Upset access to the three chains of the reset synchronizer

// Bit 0 of a target is the first stage and bit 1 the second stage of chain
// `copy`. The writes are nonblocking, because Verilator refuses a blocking
// write to a vector that the design writes with nonblocking ones. The new
// value lands in the same time step.
module gld_upset_sync_access ();
  import gld_upset_pkg::*;

  gld_upset_target target;

  initial begin
    target = new(2, KindResetSync);
    upset_register(target, $sformatf("%m"));
    fork
      forever begin
        logic [2:0] mask;
        @(target.flip_request);
        mask = 3'b001 << target.copy;
        if (target.bit_index == 0) gld_reset_sync.first_stage <= gld_reset_sync.first_stage ^ mask;
        else gld_reset_sync.second_stage <= gld_reset_sync.second_stage ^ mask;
      end
      forever begin
        @(target.probe_request);
        target.agree = gld_reset_sync.first_stage inside {3'b000, 3'b111} &&
                       gld_reset_sync.second_stage inside {3'b000, 3'b111};
        target.nonzero = |gld_reset_sync.second_stage;
        target.value = ProbeWidth'({gld_reset_sync.first_stage, gld_reset_sync.second_stage});
      end
    join
  end
endmodule

bind gld_reset_sync gld_upset_sync_access u_upset_access ();
