rtl/imc_pkg.sv
rtl/migrate/imc_migrate_pkg.sv
rtl/common/imc_fifo.sv
rtl/common/imc_rr_arb.sv
rtl/common/imc_ram_1r1w.sv
rtl/hot/imc_hot_enc.sv
rtl/hot/imc_hot_dec.sv
rtl/cold/imc_cold_pkg.sv
rtl/cold/imc_cold_cmp_search.sv
rtl/cold/imc_cold_cmp_encoder.sv
rtl/cold/imc_cold_cmp_lane.sv
rtl/cold/imc_cold_dec_parser.sv
rtl/cold/imc_cold_dec_copy.sv
rtl/cold/imc_cold_dec_lane.sv
rtl/cold/imc_cold.sv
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
