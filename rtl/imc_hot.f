rtl/imc_pkg.sv
rtl/hot/imc_hot_pkg.sv
rtl/common/imc_fifo.sv
rtl/common/imc_rr_arb.sv
rtl/common/imc_ram_1r1w.sv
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
