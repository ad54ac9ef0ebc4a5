[tasks]
bmc

[options]
mode bmc
# Bounded: depth 8 and k-induction at depth 2 do not finish within ten minutes.
depth 7
timeout 570

[engines]
smtbmc yices

[script]
read_slang -D FORMAL gl_pkg.sv gl_mshr_alloc.sv gl_mshr_answer.sv gl_mshr_fill.sv gl_mshr_entry.sv gl_mshr.sv gl_formal_source.sv gl_formal_mshr.sv --top gl_formal_mshr
prep -flatten -top gl_formal_mshr

[files]
../rtl/gl_pkg.sv
../rtl/gl_mshr_alloc.sv
../rtl/gl_mshr_answer.sv
../rtl/gl_mshr_fill.sv
../rtl/gl_mshr_entry.sv
../rtl/gl_mshr.sv
gl_formal_source.sv
gl_formal_mshr.sv
