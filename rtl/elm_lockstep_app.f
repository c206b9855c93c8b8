# File list of the elm_lockstep_app split-lock top, in compile order, from the repository root.
rtl/pkg/elm_isa_pkg.sv
rtl/pkg/elm_pkg.sv
rtl/debug/elm_dbg_pkg.sv
rtl/common/elm_age_arb.sv
rtl/common/elm_clk_gate.sv
rtl/common/elm_credit_cnt.sv
rtl/common/elm_fifo.sv
rtl/common/elm_lzc.sv
rtl/common/elm_onehot_mux.sv
rtl/common/elm_parity.sv
rtl/common/elm_popcount.sv
rtl/common/elm_ram_1p.sv
rtl/common/elm_ram_1r1w.sv
rtl/common/elm_rr_arb.sv
rtl/common/elm_rst_sync.sv
rtl/common/elm_secded_72_64_dec.sv
rtl/common/elm_secded_72_64_enc.sv
rtl/common/elm_spill_reg.sv
rtl/common/elm_sync.sv
rtl/common/elm_sync_handshake.sv
rtl/common/elm_sync_pulse.sv
rtl/mmu/elm_tlb.sv
rtl/mmu/elm_tlb_miss.sv
rtl/mmu/elm_tlb_err.sv
# MMU units (L2 TLB, walk cache, walkers)
rtl/mmu/elm_phys_check.sv
rtl/mmu/elm_l2tlb.sv
rtl/mmu/elm_walk_cache.sv
rtl/mmu/elm_ptw.sv
rtl/mmu/elm_mmu_fill.sv
rtl/mmu/elm_mmu_err.sv
rtl/mmu/elm_mmu_walk.sv
rtl/mmu/elm_mmu.sv
# (end of MMU units)
rtl/frontend/elm_fe_pkg.sv
rtl/frontend/elm_tage_pkg.sv
rtl/frontend/elm_btb.sv
rtl/frontend/elm_f1_predict.sv
rtl/frontend/elm_fe_restore.sv
rtl/frontend/elm_fetch_pc.sv
rtl/frontend/elm_fetch_queue.sv
rtl/frontend/elm_frontend.sv
rtl/frontend/elm_gshare.sv
rtl/frontend/elm_predecode_f3.sv
rtl/frontend/elm_fe_f3.sv
rtl/frontend/elm_fe_dir.sv
rtl/frontend/elm_fe_inflight.sv
rtl/frontend/elm_fe_nfp.sv
rtl/frontend/elm_fe_f1.sv
rtl/frontend/elm_fe_spec.sv
rtl/frontend/elm_ras.sv
rtl/frontend/elm_realign.sv
rtl/frontend/elm_resume_buf.sv
rtl/frontend/elm_rb_prefetch.sv
rtl/frontend/elm_rb_capture.sv
rtl/frontend/elm_rvc_expand.sv
rtl/frontend/elm_tage_hist.sv
rtl/frontend/elm_tage_update.sv
rtl/frontend/elm_tage.sv
rtl/icache/elm_icache_pkg.sv
rtl/icache/elm_icache.sv
rtl/icache/elm_icache_arrays.sv
rtl/icache/elm_icache_lookup.sv
rtl/icache/elm_icache_miss.sv
rtl/icache/elm_icache_pq.sv
rtl/decode/elm_decode.sv
rtl/decode/elm_decode_fp.sv
rtl/decode/elm_decode_int.sv
rtl/decode/elm_decode_slot.sv
rtl/rename/elm_rename.sv
rtl/rename/elm_rename_busy.sv
rtl/rename/elm_rename_ckpt.sv
rtl/rename/elm_rename_d2.sv
rtl/rename/elm_rename_dispatch.sv
rtl/rename/elm_rename_freelist.sv
rtl/rename/elm_rename_group.sv
rtl/rename/elm_rename_map.sv
rtl/rob/elm_rob.sv
rtl/rob/elm_rob_bank.sv
rtl/commit/elm_commit_pkg.sv
rtl/commit/elm_commit.sv
rtl/commit/elm_counters.sv
rtl/commit/elm_csr_file.sv
rtl/commit/elm_dbg_csrs.sv
rtl/commit/elm_trig_csrs.sv
rtl/commit/elm_trig_match.sv
rtl/commit/elm_pmp_csrs.sv
rtl/commit/elm_trap_csrs.sv
rtl/commit/elm_irq_sel.sv
rtl/commit/elm_trap_trig.sv
rtl/commit/elm_retire_report.sv
rtl/commit/elm_commit_npc.sv
rtl/commit/elm_trap_vec.sv
rtl/commit/elm_trap_ctrl.sv
rtl/issue/elm_fp_iq.sv
rtl/issue/elm_fp_issue.sv
rtl/issue/elm_int_iq.sv
rtl/issue/elm_iq_age_matrix.sv
rtl/issue/elm_iq_alloc_src.sv
rtl/issue/elm_iq_dis_kill_chk.sv
rtl/issue/elm_iq_src.sv
rtl/issue/elm_issue.sv
rtl/issue/elm_mem_iq_ssdep.sv
rtl/issue/elm_mem_iq_src.sv
rtl/issue/elm_mem_iq.sv
rtl/exu/elm_alu.sv
rtl/exu/elm_div.sv
rtl/exu/elm_exu.sv
rtl/exu/elm_exu_wb.sv
rtl/exu/elm_exu_branch.sv
rtl/exu/elm_exu_bypass.sv
rtl/exu/elm_exu_csr.sv
rtl/exu/elm_exu_mem.sv
rtl/exu/elm_exu_ecc.sv
rtl/exu/elm_int_regfile.sv
rtl/exu/elm_mul.sv
rtl/lsu/elm_lsu_pkg.sv
rtl/lsu/elm_ldq.sv
rtl/lsu/elm_lsu.sv
rtl/lsu/elm_lsu_device.sv
rtl/lsu/elm_lsu_amo.sv
rtl/lsu/elm_lsu_ssp.sv
rtl/lsu/elm_lsu_forward.sv
rtl/lsu/elm_lsu_m2.sv
rtl/lsu/elm_lsu_pipe.sv
rtl/lsu/elm_lsu_trig.sv
rtl/lsu/elm_lsu_replay.sv
rtl/lsu/elm_stq.sv
rtl/dcache/elm_dcache.sv
rtl/dcache/elm_dcache_atomic.sv
rtl/dcache/elm_dcache_ctrl.sv
rtl/dcache/elm_dcache_data.sv
rtl/dcache/elm_dcache_err.sv
rtl/dcache/elm_dcache_inj.sv
rtl/dcache/elm_dcache_ldpipe.sv
rtl/dcache/elm_dcache_line.sv
rtl/dcache/elm_dcache_lookup.sv
rtl/dcache/elm_dcache_m2.sv
rtl/dcache/elm_dcache_merge.sv
rtl/dcache/elm_dcache_mshr.sv
rtl/dcache/elm_dcache_opsel.sv
rtl/dcache/elm_dcache_pipe.sv
rtl/dcache/elm_dcache_prefetch.sv
rtl/dcache/elm_dcache_repair.sv
rtl/dcache/elm_dcache_rmw.sv
rtl/dcache/elm_dcache_snoop.sv
rtl/dcache/elm_dcache_tagport.sv
rtl/dcache/elm_dcache_tags.sv
rtl/dcache/elm_dcache_wbbuf.sv
# FPU
rtl/fpu/elm_fpu_pkg.sv
rtl/fpu/elm_fpu_csa.sv
rtl/fpu/elm_fpu_round.sv
rtl/fpu/elm_fpu_sgncmp.sv
rtl/fpu/elm_fpu_fma.sv
rtl/fpu/elm_fpu_misc.sv
rtl/fpu/elm_fpu_divsqrt.sv
rtl/fpu/elm_fpu.sv
rtl/fpu/elm_fp_exu.sv
rtl/fpu/elm_fp_exu_f2i.sv
rtl/fpu/elm_fp_exu_ecc.sv
rtl/fpu/elm_fp_regfile.sv
# (end of FPU)
rtl/biu/elm_biu.sv
rtl/biu/elm_biu_arb.sv
rtl/biu/elm_biu_req_chan.sv
rtl/biu/elm_biu_timers.sv
# Safety unit
rtl/safety/elm_safety_records.sv
rtl/safety/elm_safety_ref.sv
rtl/safety/elm_safety.sv
# (end of safety unit)
# Debug Module
rtl/debug/elm_dm_cmd.sv
rtl/debug/elm_dm.sv
# (end of Debug Module)
rtl/top/elm_hart_rst.sv
rtl/top/elm_core.sv
# Split-lock lockstep top
rtl/lockstep/elm_ls_pkg.sv
rtl/lockstep/elm_ls_delay.sv
rtl/lockstep/elm_ls_cmp_group.sv
rtl/lockstep/elm_ls_compare.sv
rtl/lockstep/elm_ls_record.sv
rtl/lockstep/elm_ls_ref.sv
rtl/lockstep/elm_lockstep.sv
rtl/lockstep/elm_lockstep_app.sv
# (end of split-lock lockstep top)
