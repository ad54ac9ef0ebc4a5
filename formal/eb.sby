[tasks]
depth2

[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
read_slang -D FORMAL gl_eb.sv gl_formal_source.sv gl_formal_order.sv gl_formal_eb.sv --top gl_formal_eb
prep -top gl_formal_eb

[files]
../rtl/gl_eb.sv
gl_formal_source.sv
gl_formal_order.sv
gl_formal_eb.sv
