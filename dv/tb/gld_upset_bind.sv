// Upset access to the copies of every protected register

// Bound into every gld_tmr_reg, whose copies it reaches by the upward name
// gld_tmr_reg. Streaming takes every type of copy, scalars and enums
// included, with no cast, and an enum copy may take a value outside its type
// as a real upset would.
module gld_upset_reg_access #(
    parameter int Width = 1
) ();
  import gld_upset_pkg::*;

  gld_upset_target target;

  initial begin
    target = new(Width, KindRegister);
    upset_register(target, $sformatf("%m"));
    fork
      forever begin
        logic [Width-1:0] bits;
        @(target.flip_request);
        bits = {>>{gld_tmr_reg.copies[target.copy]}};
        bits[target.bit_index] = ~bits[target.bit_index];
        {>>{gld_tmr_reg.copies[target.copy]}} = bits;
      end
      forever begin
        logic [Width-1:0] bits;
        @(target.probe_request);
        target.agree = gld_tmr_reg.copies[0] === gld_tmr_reg.copies[1] &&
                       gld_tmr_reg.copies[1] === gld_tmr_reg.copies[2];
        bits = {>>{gld_tmr_reg.value}};
        target.nonzero = |bits;
        target.value = ProbeWidth'(bits);
      end
    join
  end
endmodule

bind gld_tmr_reg gld_upset_reg_access #(.Width($bits(value))) u_upset_access ();
