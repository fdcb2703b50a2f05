# Upset covers on the model of tmr_reg.sby
[options]
mode cover
depth 6

[engines]
smtbmc yices

[script]
# SYNTHESIS leaves out the RTL's own assertions, which the frontend does not read
read_slang -D SYNTHESIS --top tmr_reg_top gld_tmr_reg.sv tmr_reg_top.sv
hierarchy -top tmr_reg_top
proc
flatten
# The map instantiates the flop it maps, so one pass only
techmap -max_iter 1 -map tmr_upset_map.v c:$driver$u_reg.copies[*]
cd tmr_reg_top
connect -set $driver$u_reg.copies[0].upset upset[3:0]
connect -set $driver$u_reg.copies[1].upset upset[7:4]
connect -set $driver$u_reg.copies[2].upset upset[11:8]
cd
prep -top tmr_reg_top

[files]
../../rtl/common/gld_tmr_reg.sv
tmr_upset_map.v
tmr_reg_top.sv
