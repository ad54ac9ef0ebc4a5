[tasks]
depth2
depth4

[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
depth2: read_slang -D FORMAL -G Depth=2 gl_fifo.sv gl_formal_source.sv gl_formal_order.sv gl_formal_fifo.sv --top gl_formal_fifo
depth4: read_slang -D FORMAL -G Depth=4 gl_fifo.sv gl_formal_source.sv gl_formal_order.sv gl_formal_fifo.sv --top gl_formal_fifo
prep -top gl_formal_fifo

[files]
../rtl/gl_fifo.sv
gl_formal_source.sv
gl_formal_order.sv
gl_formal_fifo.sv
