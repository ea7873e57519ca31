psb_pkg.sv
psb_gf_pkg.sv
psb_crc_pkg.sv
psb_fq_pkg.sv
psb_resume_pkg.sv
psb_ram_pkg.sv
psb_sync.sv
psb_ram_hold.sv
psb_ram_sp.sv
psb_ram_1r1w.sv
psb_fifo.sv
psb_pwrmon_div.sv
psb_pwrmon_health.sv
psb_pwrmon.sv
psb_seq_energy.sv
psb_seq_drain.sv
psb_seq_chain.sv
psb_seq_cmd.sv
psb_seq.sv
psb_fence.sv
psb_wcq_walk.sv
psb_wcq.sv
psb_rdma_lane.sv
psb_rdma.sv
psb_bch_enc.sv
psb_bchenc.sv
psb_fq_pool.sv
psb_fq_die.sv
psb_fq_done.sv
psb_fq_place.sv
psb_fq_route.sv
psb_fq_read.sv
psb_fq.sv
psb_ckpt_status.sv
psb_ckpt_journal.sv
psb_ckpt_seal.sv
psb_ckpt_chain.sv
psb_ckpt_fill.sv
psb_ckpt_job.sv
psb_ckpt.sv
psb_bchdec_gf_mul.sv
psb_bchdec_gf_map.sv
psb_bchdec_syn.sv
psb_bchdec_bm.sv
psb_bchdec_chien.sv
psb_bchdec.sv
psb_resume_check.sv
psb_resume_fetch.sv
psb_resume_newest.sv
psb_resume_result.sv
psb_resume_walk.sv
psb_resume_seal.sv
psb_resume_scan.sv
psb_resume_table.sv
psb_resume.sv
psb_regs_cfg.sv
psb_regs_event.sv
psb_regs_log.sv
psb_regs.sv
psb_top.sv
