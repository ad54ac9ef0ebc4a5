[tasks]
m28

[options]
mode prove
depth 3
timeout 300

[engines]
smtbmc yices

[script]
read_slang -D FORMAL gl_pkg.sv gl_amo_flush.sv gl_amo_flush_mutant.sv gl_formal_flush_equiv.sv --top gl_formal_flush_equiv
prep -flatten -top gl_formal_flush_equiv
# The mutant's reset branch loads send_step_q with itself, an asynchronous
# load whose value is its own output, which the proof flow would see as a
# loop. That register is mapped to a clock enable once its load value is
# checked to be its output.
select -assert-count 1 w:u_gate.send_step_q %ci1:+$aldff[Q] t:$aldff %i %ci1:+[AD] w:u_gate.send_step_q %i
techmap -map gl_formal_hold_load.v w:u_gate.send_step_q %ci1:+$aldff[Q] t:$aldff %i

[files]
@ROOT@/rtl/gl_pkg.sv
@ROOT@/rtl/gl_amo_flush.sv
@MUTANT@/gl_amo_flush_mutant.sv
@ROOT@/formal/gl_formal_flush_equiv.sv
@ROOT@/formal/gl_formal_hold_load.v
