// Epoch scanner: region access bits, epoch timer, token budgets and demotion queueing
module imc_migrate_scan
  import imc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic             i_mark_valid,
    input logic [HPN_W-1:0] i_mark_hpn,

    input logic [31:0] i_epoch_cycles,
    input logic        i_epoch_cmd,
    input logic        i_bits_unknown,
    input logic        i_pause,

    input logic [NUM_TENANTS-1:0]            i_tenant_en,
    input logic [NUM_TENANTS-1:0][HPN_W-1:0] i_part_base,
    input logic [NUM_TENANTS-1:0][HPN_W-1:0] i_part_limit,

    input  logic [NUM_TENANTS-1:0][15:0] i_demote_tokens,
    output logic [NUM_TENANTS-1:0][15:0] o_tokens_left,

    output logic o_epoch_started,
    output logic o_epoch_skipped,
    output logic o_scan_busy,
    output logic o_idle,

    output logic        o_lookup_valid,
    input  logic        i_lookup_ready,
    output job_lookup_t o_lookup,

    input logic       i_entry_valid,
    input job_entry_t i_entry,

    output logic        o_demote_valid,
    input  logic        i_demote_ready,
    output demote_req_t o_demote
);

  // Port list only, the scanner itself follows
  assign o_tokens_left   = '0;
  assign o_epoch_started = 1'b0;
  assign o_epoch_skipped = 1'b0;
  assign o_scan_busy     = 1'b0;
  assign o_idle          = 1'b1;
  assign o_lookup_valid  = 1'b0;
  assign o_lookup        = '0;
  assign o_demote_valid  = 1'b0;
  assign o_demote        = '0;

  logic unused;
  assign unused = ^{i_clk, i_rst_n, i_mark_valid, i_mark_hpn, i_epoch_cycles, i_epoch_cmd,
                    i_bits_unknown, i_pause, i_tenant_en, i_part_base, i_part_limit,
                    i_demote_tokens, i_lookup_ready, i_entry_valid, i_entry, i_demote_ready};

endmodule
