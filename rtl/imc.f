rtl/imc_pkg.sv
rtl/common/imc_fifo.sv
rtl/common/imc_rr_arb.sv
rtl/common/imc_ram_1p.sv
rtl/common/imc_ram_1r1w.sv
rtl/ingress/imc_ingress_pkg.sv
rtl/ingress/imc_ingress_decode.sv
rtl/ingress/imc_ingress_front.sv
rtl/ingress/imc_ingress_pick.sv
rtl/ingress/imc_ingress_ring.sv
rtl/ingress/imc_ingress_accept.sv
rtl/ingress/imc_ingress_lock.sv
rtl/ingress/imc_ingress_trackers.sv
rtl/ingress/imc_ingress_wdata.sv
rtl/ingress/imc_ingress_rsp.sv
rtl/ingress/imc_ingress_bufs.sv
rtl/ingress/imc_ingress.sv
rtl/xlat/imc_xlat_pkg.sv
rtl/xlat/imc_xlat_field.sv
rtl/xlat/imc_xlat_tags.sv
rtl/xlat/imc_xlat_mshr.sv
rtl/xlat/imc_xlat_wb.sv
rtl/xlat/imc_xlat_issue.sv
rtl/xlat/imc_xlat.sv
rtl/hot/imc_hot_pkg.sv
rtl/hot/imc_hot_enc.sv
rtl/hot/imc_hot_dec.sv
rtl/hot/imc_hot_reqs.sv
rtl/hot/imc_hot_rd_gen.sv
rtl/hot/imc_hot_rd_sched.sv
rtl/hot/imc_hot_rd_data.sv
rtl/hot/imc_hot_wr_issue.sv
rtl/hot/imc_hot_wr_seq.sv
rtl/hot/imc_hot_wr_burst.sv
rtl/hot/imc_hot_commit_upd.sv
rtl/hot/imc_hot_commit.sv
rtl/hot/imc_hot.sv
rtl/memport/imc_memport_pkg.sv
rtl/memport/imc_memport_slot_pool.sv
rtl/memport/imc_memport_issue.sv
rtl/memport/imc_memport_drr.sv
rtl/memport/imc_memport_limiter.sv
rtl/memport/imc_memport_rd_route.sv
rtl/memport/imc_memport_wr_path.sv
rtl/memport/imc_memport.sv
rtl/alloc/imc_alloc_mem.sv
rtl/alloc/imc_alloc_lists.sv
rtl/alloc/imc_alloc_quota.sv
rtl/alloc/imc_alloc_ctrl.sv
rtl/alloc/imc_alloc.sv
rtl/cold/imc_cold_pkg.sv
rtl/cold/imc_cold_cmp_search.sv
rtl/cold/imc_cold_cmp_encoder.sv
rtl/cold/imc_cold_cmp_lane.sv
rtl/cold/imc_cold_dec_parser.sv
rtl/cold/imc_cold_dec_copy.sv
rtl/cold/imc_cold_dec_lane.sv
rtl/cold/imc_cold.sv
rtl/migrate/imc_migrate_pkg.sv
rtl/migrate/imc_migrate_arb.sv
rtl/migrate/imc_migrate_queue.sv
rtl/migrate/imc_migrate_feed.sv
rtl/migrate/imc_migrate_load.sv
rtl/migrate/imc_migrate_cold_load.sv
rtl/migrate/imc_migrate_answer.sv
rtl/migrate/imc_migrate_merge.sv
rtl/migrate/imc_migrate_choose.sv
rtl/migrate/imc_migrate_compress.sv
rtl/migrate/imc_migrate_pack.sv
rtl/migrate/imc_migrate_write.sv
rtl/migrate/imc_migrate_job.sv
rtl/migrate/imc_migrate_access.sv
rtl/migrate/imc_migrate_hot.sv
rtl/migrate/imc_migrate_scan.sv
rtl/migrate/imc_migrate_release.sv
rtl/migrate/imc_migrate.sv
rtl/regs/imc_regs_pkg.sv
rtl/regs/imc_regs_counters.sv
rtl/regs/imc_regs_cmd.sv
rtl/regs/imc_regs.sv
rtl/imc_top.sv
