rtl/gl_pkg.sv
rtl/gl_eb.sv
rtl/gl_fifo.sv
rtl/gl_rr_arb.sv
rtl/gl_prio_arb.sv
rtl/gl_credit_tx.sv
rtl/gl_credit_rx.sv
rtl/gl_ram_1p.sv
rtl/gl_amo_regs.sv
rtl/gl_amo_alu.sv
rtl/gl_amo_flush.sv
rtl/gl_amo.sv
rtl/gl_coh_pkg.sv
rtl/gl_coh.sv
rtl/gl_coh_admit.sv
rtl/gl_coh_buf.sv
rtl/gl_coh_decide.sv
rtl/gl_coh_lookup.sv
rtl/gl_coh_notice.sv
rtl/gl_coh_track.sv
rtl/gl_coh_write.sv
rtl/gl_coh_maint.sv
rtl/gl_coh_result.sv
rtl/gl_data_arr.sv
rtl/gl_fab.sv
rtl/gl_fab_bypass.sv
rtl/gl_fab_link.sv
rtl/gl_fab_queue.sv
rtl/gl_fab_req.sv
rtl/gl_fab_rsp_in.sv
rtl/gl_fab_rx_guard.sv
rtl/gl_ld_pipe.sv
rtl/gl_ld_pipe_rsp.sv
rtl/gl_mshr.sv
rtl/gl_mshr_alloc.sv
rtl/gl_mshr_answer.sv
rtl/gl_mshr_fill.sv
rtl/gl_mshr_entry.sv
rtl/gl_st_buf.sv
rtl/gl_st_buf_fwd.sv
rtl/gl_st_buf_rmw.sv
rtl/gl_tag_arr.sv
rtl/gl_l1d.sv
rtl/gl_l1d_large.sv
