rtl/imc_pkg.sv
-f rtl/macros.f
rtl/common/imc_fifo.sv
rtl/common/imc_rr_arb.sv
rtl/common/imc_ram_1r1w.sv
rtl/migrate/imc_migrate_access.sv
rtl/migrate/imc_migrate_hot.sv
rtl/migrate/imc_migrate_scan.sv
dv/unit/scan/tb_scan.sv
