[tasks]
entries4

[options]
mode prove
depth 3
timeout 300

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -G NarrowLines=1 gl_pkg.sv gl_st_buf_fwd.sv gl_st_buf_rmw.sv gl_st_buf.sv gl_formal_source.sv gl_formal_st_buf.sv --top gl_formal_st_buf
prep -flatten -top gl_formal_st_buf
# Out-of-range part selects map to x bits, which become free values.
techmap
opt -fast
setundef -anyseq

[files]
../rtl/gl_pkg.sv
../rtl/gl_st_buf_fwd.sv
../rtl/gl_st_buf_rmw.sv
../rtl/gl_st_buf.sv
gl_formal_source.sv
gl_formal_st_buf.sv
