[tasks]
depth2
depth4
depth6

[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
depth2: read_slang -D FORMAL -G MaxCredits=2 -G Depth=2 gl_credit_tx.sv gl_credit_rx.sv gl_formal_source.sv gl_formal_order.sv gl_formal_credit.sv --top gl_formal_credit
depth4: read_slang -D FORMAL -G MaxCredits=4 -G Depth=4 gl_credit_tx.sv gl_credit_rx.sv gl_formal_source.sv gl_formal_order.sv gl_formal_credit.sv --top gl_formal_credit
depth6: read_slang -D FORMAL -G MaxCredits=16 -G Depth=6 gl_credit_tx.sv gl_credit_rx.sv gl_formal_source.sv gl_formal_order.sv gl_formal_credit.sv --top gl_formal_credit
prep -top gl_formal_credit

[files]
../rtl/gl_credit_tx.sv
../rtl/gl_credit_rx.sv
gl_formal_source.sv
gl_formal_order.sv
gl_formal_credit.sv
