[tasks]
snoop

[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
read_slang -D FORMAL gl_pkg.sv gl_eb.sv gl_rr_arb.sv gl_credit_tx.sv gl_credit_rx.sv gl_fab_link.sv gl_fab_bypass.sv gl_fab_queue.sv gl_fab_req.sv gl_fab_rsp_in.sv gl_fab_rx_guard.sv gl_fab.sv gl_formal_source.sv gl_formal_fab.sv --top gl_formal_fab
prep -flatten -top gl_formal_fab

[files]
../rtl/gl_pkg.sv
../rtl/gl_eb.sv
../rtl/gl_rr_arb.sv
../rtl/gl_credit_tx.sv
../rtl/gl_credit_rx.sv
../rtl/gl_fab_link.sv
../rtl/gl_fab_bypass.sv
../rtl/gl_fab_queue.sv
../rtl/gl_fab_req.sv
../rtl/gl_fab_rsp_in.sv
../rtl/gl_fab_rx_guard.sv
../rtl/gl_fab.sv
gl_formal_source.sv
gl_formal_fab.sv
