rtl/imc_pkg.sv
rtl/migrate/imc_migrate_pkg.sv
rtl/common/imc_fifo.sv
rtl/common/imc_rr_arb.sv
rtl/common/imc_ram_1r1w.sv
rtl/hot/imc_hot_enc.sv
rtl/hot/imc_hot_dec.sv
rtl/migrate/imc_migrate_arb.sv
rtl/migrate/imc_migrate_queue.sv
rtl/migrate/imc_migrate_load.sv
rtl/migrate/imc_migrate_merge.sv
rtl/migrate/imc_migrate_choose.sv
rtl/migrate/imc_migrate_write.sv
rtl/migrate/imc_migrate_job.sv
rtl/migrate/imc_migrate_access.sv
rtl/migrate/imc_migrate_scan.sv
rtl/migrate/imc_migrate.sv
