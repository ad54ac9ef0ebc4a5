[tasks]
small
large

[options]
mode prove
depth 4
timeout 300

[engines]
smtbmc bitwuzla

[script]
small: read_slang -D FORMAL gl_pkg.sv gl_eb.sv gl_fifo.sv gl_prio_arb.sv gl_coh_pkg.sv gl_coh_admit.sv gl_coh_lookup.sv gl_coh_maint.sv gl_coh_decide.sv gl_coh_write.sv gl_coh_buf.sv gl_coh_track.sv gl_coh_notice.sv gl_coh_result.sv gl_coh.sv gl_formal_coh_lock.sv --top gl_formal_coh_lock
large: read_slang -D FORMAL gl_pkg.sv gl_eb.sv gl_fifo.sv gl_prio_arb.sv gl_coh_pkg.sv gl_coh_admit.sv gl_coh_lookup.sv gl_coh_maint.sv gl_coh_decide.sv gl_coh_write.sv gl_coh_buf.sv gl_coh_track.sv gl_coh_notice.sv gl_coh_result.sv gl_coh.sv gl_formal_coh_lock.sv -G LargeBuild=1 --top gl_formal_coh_lock
prep -flatten -top gl_formal_coh_lock

[files]
../rtl/gl_pkg.sv
../rtl/gl_eb.sv
../rtl/gl_fifo.sv
../rtl/gl_prio_arb.sv
../rtl/gl_coh_pkg.sv
../rtl/gl_coh_admit.sv
../rtl/gl_coh_lookup.sv
../rtl/gl_coh_maint.sv
../rtl/gl_coh_decide.sv
../rtl/gl_coh_write.sv
../rtl/gl_coh_buf.sv
../rtl/gl_coh_track.sv
../rtl/gl_coh_notice.sv
../rtl/gl_coh_result.sv
../rtl/gl_coh.sv
gl_formal_coh_lock.sv
