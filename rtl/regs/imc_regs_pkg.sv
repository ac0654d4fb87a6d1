// Register map of the control block
// verilator lint_off UNUSEDPARAM
// The map also lists reserved bits and ranges that no logic reads.
package imc_regs_pkg;
  import imc_pkg::*;

  // Global registers
  localparam logic [APB_ADDR_W-1:0] REG_ID = 16'h000;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 16'h004;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 16'h008;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 16'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 16'h010;
  localparam logic [APB_ADDR_W-1:0] REG_TENANT_EN = 16'h014;
  localparam logic [APB_ADDR_W-1:0] REG_MAP_BASE = 16'h020;
  localparam logic [APB_ADDR_W-1:0] REG_REC_BASE = 16'h024;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL_BASE = 16'h028;
  localparam logic [APB_ADDR_W-1:0] REG_DATA_BASE = 16'h02C;
  localparam logic [APB_ADDR_W-1:0] REG_DATA_LIMIT = 16'h030;
  localparam logic [APB_ADDR_W-1:0] REG_BG_SHARE = 16'h034;
  localparam logic [APB_ADDR_W-1:0] REG_EPOCH_CYCLES = 16'h038;
  localparam logic [APB_ADDR_W-1:0] REG_FREE_WMARK_LO = 16'h03C;
  localparam logic [APB_ADDR_W-1:0] REG_FREE_WMARK_HI = 16'h040;
  localparam logic [APB_ADDR_W-1:0] REG_WMARK_STATUS = 16'h044;
  localparam logic [APB_ADDR_W-1:0] REG_EPOCH_COUNT = 16'h048;
  localparam logic [APB_ADDR_W-1:0] REG_EPOCH_SKIPPED = 16'h04C;
  localparam logic [APB_ADDR_W-1:0] REG_RELEASE_TENANT = 16'h050;
  localparam logic [APB_ADDR_W-1:0] REG_RELEASE_FIRST = 16'h054;
  localparam logic [APB_ADDR_W-1:0] REG_RELEASE_LIMIT = 16'h058;
  localparam logic [APB_ADDR_W-1:0] REG_RELEASE_NEXT = 16'h05C;

  // Per-tenant registers at TENANT_BASE + TENANT_STRIDE * tenant
  localparam logic [APB_ADDR_W-1:0] TENANT_BASE = 16'h100;
  localparam logic [APB_ADDR_W-1:0] TENANT_STRIDE = 16'h040;
  localparam logic [APB_ADDR_W-1:0] TREG_PART_BASE = 16'h00;
  localparam logic [APB_ADDR_W-1:0] TREG_PART_LIMIT = 16'h04;
  localparam logic [APB_ADDR_W-1:0] TREG_WEIGHT = 16'h08;
  localparam logic [APB_ADDR_W-1:0] TREG_WAY_MASK = 16'h0C;
  localparam logic [APB_ADDR_W-1:0] TREG_SHARED_TRK_CAP = 16'h10;
  localparam logic [APB_ADDR_W-1:0] TREG_QUOTA_LO = 16'h14;
  localparam logic [APB_ADDR_W-1:0] TREG_QUOTA_HI = 16'h18;
  localparam logic [APB_ADDR_W-1:0] TREG_USAGE_LO = 16'h1C;
  localparam logic [APB_ADDR_W-1:0] TREG_USAGE_HI = 16'h20;
  localparam logic [APB_ADDR_W-1:0] TREG_CHUNK_BYTES_LO = 16'h24;
  localparam logic [APB_ADDR_W-1:0] TREG_CHUNK_BYTES_HI = 16'h28;
  localparam logic [APB_ADDR_W-1:0] TREG_USAGE_WMARK_LO = 16'h2C;
  localparam logic [APB_ADDR_W-1:0] TREG_USAGE_WMARK_HI = 16'h30;
  localparam logic [APB_ADDR_W-1:0] TREG_DEMOTE_TOKENS = 16'h34;
  localparam logic [APB_ADDR_W-1:0] TREG_TOKENS_LEFT = 16'h38;

  // Counters at COUNTER_BASE + COUNTER_STRIDE * tenant + 8 * counter
  localparam logic [APB_ADDR_W-1:0] COUNTER_BASE = 16'h1000;
  localparam logic [APB_ADDR_W-1:0] COUNTER_STRIDE = 16'h200;

  // Identification
  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h494D_4301;

  // CTRL bits
  localparam int CTRL_INIT = 0;
  localparam int CTRL_FLUSH = 1;
  localparam int CTRL_RESTORE = 2;
  localparam int CTRL_EPOCH = 3;
  localparam int CTRL_RESUME = 4;
  localparam int CTRL_RELEASE = 5;

  // STATUS bits
  localparam int STATUS_INIT_BUSY = 0;
  localparam int STATUS_FLUSH_BUSY = 1;
  localparam int STATUS_RESTORE_BUSY = 2;
  localparam int STATUS_READY = 3;
  localparam int STATUS_JOBS_PAUSED = 4;
  localparam int STATUS_META_ERR = 5;
  localparam int STATUS_MIG_ERR = 6;
  localparam int STATUS_RESTORE_ERR = 7;
  localparam int STATUS_IDLE = 8;
  localparam int STATUS_SCAN_BUSY = 9;
  localparam int STATUS_RELEASE_BUSY = 10;
  localparam int STATUS_RELEASE_DONE = 11;
  localparam int STATUS_RELEASE_ERR = 12;
  localparam int STATUS_ALLOC_FENCED = 13;

  // IRQ_STATUS and IRQ_ENABLE bits
  localparam int IRQ_META_ERR = 0;
  localparam int IRQ_MIG_ERR = 1;
  localparam int IRQ_LOW_SPACE = 2;
  localparam int IRQ_USAGE_WMARK = 3;
  localparam int IRQ_FLUSH_DONE = 4;
  localparam int IRQ_INIT_DONE = 5;
  localparam int IRQ_RESTORE_DONE = 6;
  localparam int IRQ_RELEASE_DONE = 7;
  localparam int IRQ_ALLOC_FENCE = 8;
  localparam int NUM_IRQS = 9;

  // WMARK_STATUS bits, the live conditions behind IRQ LOW_SPACE and USAGE_WMARK
  localparam int WMARK_LOW_SPACE = 0;
  localparam int WMARK_USAGE_OVER = 4;

  // Field widths and reset values
  localparam int PAGE_W = DRAM_ADDR_W - 12;
  localparam int LIMIT_W = PAGE_W + 1;
  localparam int TRK_CAP_W = 6;
  localparam int TOKEN_W = 16;
  localparam logic [PAGE_W-1:0] MAP_BASE_RESET = 23'h0;
  localparam logic [PAGE_W-1:0] REC_BASE_RESET = 23'h20000;
  localparam logic [PAGE_W-1:0] CTRL_BASE_RESET = 23'h28000;
  localparam logic [PAGE_W-1:0] DATA_BASE_RESET = 23'h28001;
  localparam logic [LIMIT_W-1:0] DATA_LIMIT_RESET = 24'h800000;
  localparam logic [BG_SHARE_W-1:0] BG_SHARE_RESET = 13'd1024;
  localparam logic [BG_SHARE_W-1:0] BG_SHARE_MIN = 13'd16;
  localparam logic [WEIGHT_W-1:0] WEIGHT_RESET = 4'd1;
  localparam logic [TRK_CAP_W-1:0] TRK_CAP_RESET = 6'd8;
  localparam logic [TRK_CAP_W-1:0] TRK_CAP_MAX = 6'd32;
  localparam logic [TOKEN_W-1:0] DEMOTE_TOKENS_RESET = 16'd16;

endpackage
// verilator lint_on UNUSEDPARAM
