// APB register block with the per-tenant configuration, the command sequencer, the
// counters and the interrupt. The read data is picked in the APB setup phase and held
// in a register for the access phase, so the block answers with no wait state and no
// path runs from PADDR to PRDATA within one cycle.
module imc_regs
  import imc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [APB_DATA_W-1:0] i_pwdata,
    output logic [APB_DATA_W-1:0] o_prdata,
    output logic                  o_pready,
    output logic                  o_pslverr,
    output logic                  o_irq,

    // Configuration
    output logic [NUM_TENANTS-1:0] o_tenant_en,  // gated by ready (init or restore done)
    output logic [NUM_TENANTS-1:0][HPN_W-1:0] o_part_base,
    output logic [NUM_TENANTS-1:0][HPN_W-1:0] o_part_limit,
    output logic [NUM_TENANTS-1:0][WEIGHT_W-1:0] o_weight,
    output logic [NUM_TENANTS-1:0][CACHE_WAYS-1:0] o_way_mask,
    output logic [NUM_TENANTS-1:0][5:0] o_shared_trk_cap,
    output logic [NUM_TENANTS-1:0][USAGE_W-1:0] o_quota,
    output logic [NUM_TENANTS-1:0][USAGE_W-1:0] o_usage_wmark,
    output logic [DRAM_ADDR_W:0] o_free_wmark,
    output logic [DRAM_ADDR_W-1:12] o_map_base,
    output logic [DRAM_ADDR_W-1:12] o_rec_base,
    output logic [DRAM_ADDR_W-1:12] o_ctrl_base,
    output logic [DRAM_ADDR_W-1:12] o_data_base,
    output logic [DRAM_ADDR_W:12] o_data_limit,
    output logic [BG_SHARE_W-1:0] o_bg_share,
    output logic [31:0] o_epoch_cycles,
    output logic [NUM_TENANTS-1:0][imc_regs_pkg::TOKEN_W-1:0] o_demote_tokens,

    // Commands and their sequencing
    output logic o_xlat_init_start,
    input  logic i_xlat_init_done,
    output logic o_alloc_init_start,
    input  logic i_alloc_init_done,
    output logic o_alloc_restore_start,
    input  logic i_alloc_restore_done,
    input  logic i_alloc_restore_err,
    output logic o_xlat_flush_start,
    input  logic i_xlat_flush_done,
    output logic o_alloc_flush_start,
    input  logic i_alloc_flush_done,
    output logic o_job_pause,
    input  logic i_migrate_idle,
    input  logic i_alloc_idle,
    input  logic i_block_idle,

    // Epochs and the scanner
    output logic                                              o_epoch_cmd,
    output logic                                              o_bits_unknown,
    input  logic                                              i_epoch_started,
    input  logic                                              i_epoch_skipped,
    input  logic                                              i_scan_busy,
    input  logic [NUM_TENANTS-1:0][imc_regs_pkg::TOKEN_W-1:0] i_tokens_left,

    // Page release, walked in imc_migrate
    output logic                o_release_cmd,
    output logic                o_release_refuse,
    output logic [TENANT_W-1:0] o_release_tenant,
    output logic [   HPN_W-1:0] o_release_first,
    output logic [   HPN_W-1:0] o_release_limit,
    input  logic                i_release_busy,
    input  logic                i_release_done,
    input  logic                i_release_err,
    input  logic [   HPN_W-1:0] i_release_next,
    input  logic                i_release_irq,

    // Events
    input logic                                i_meta_err,
    input logic                                i_alloc_fenced,
    input logic                                i_mig_err,
    input logic [  DRAM_ADDR_W:0]              i_free_bytes,
    input logic [NUM_TENANTS-1:0][USAGE_W-1:0] i_usage,
    input logic [NUM_TENANTS-1:0][USAGE_W-1:0] i_chunk_bytes,
    input logic                                i_low_space,
    input logic [NUM_TENANTS-1:0]              i_usage_over,

    // Counter increments, one bit per tenant and counter (counter_e), and a second event of
    // the same counter from another unit in the same cycle
    input logic [NUM_TENANTS-1:0][NUM_COUNTERS-1:0] i_cnt_inc,
    input logic [NUM_TENANTS-1:0][NUM_COUNTERS-1:0] i_cnt_inc_second
);

  import imc_regs_pkg::*;

  localparam int COUNTER_IDX_W = $clog2(NUM_COUNTERS);

  typedef enum logic [1:0] {
    AREA_NONE,
    AREA_GLOBAL,
    AREA_TENANT,
    AREA_COUNTER
  } area_e;

  // Stored fields
  logic [NUM_IRQS-1:0] irq_status_r;
  logic [NUM_IRQS-1:0] irq_enable_r;
  logic [NUM_TENANTS-1:0] tenant_en_r;
  logic [PAGE_W-1:0] map_base_r;
  logic [PAGE_W-1:0] rec_base_r;
  logic [PAGE_W-1:0] ctrl_base_r;
  logic [PAGE_W-1:0] data_base_r;
  logic [LIMIT_W-1:0] data_limit_r;
  logic [BG_SHARE_W-1:0] bg_share_r;
  logic [NUM_TENANTS-1:0][HPN_W-1:0] part_base_r;
  logic [NUM_TENANTS-1:0][HPN_W-1:0] part_limit_r;
  logic [NUM_TENANTS-1:0][WEIGHT_W-1:0] weight_r;
  logic [NUM_TENANTS-1:0][CACHE_WAYS-1:0] way_mask_r;
  logic [NUM_TENANTS-1:0][TRK_CAP_W-1:0] trk_cap_r;
  logic [NUM_TENANTS-1:0][USAGE_W-1:0] quota_r;
  logic [NUM_TENANTS-1:0][USAGE_W-1:0] usage_wmark_r;
  logic [DRAM_ADDR_W:0] free_wmark_r;
  logic [31:0] epoch_cycles_r;
  logic [NUM_TENANTS-1:0][TOKEN_W-1:0] demote_tokens_r;
  logic [31:0] epoch_count_r;
  logic [31:0] epoch_skipped_r;
  logic [TENANT_W-1:0] release_tenant_r;
  logic [HPN_W-1:0] release_first_r;
  logic [HPN_W-1:0] release_limit_r;
  logic low_space_r;
  logic fenced_r;
  logic [NUM_TENANTS-1:0] usage_over_r;
  logic [USAGE_W-33:0] wide_high_r;
  logic [USAGE_W-33:0] wide_high_setup_r;
  logic meta_err_r;
  logic mig_err_r;
  logic [APB_DATA_W-1:0] counter_high_r;
  logic [APB_DATA_W-1:0] counter_high_setup_r;
  logic counter_carry_setup_r;
  logic [APB_DATA_W-1:0] rdata_r;
  logic error_r;

  // Address decode
  area_e area;
  logic aligned;
  logic mapped;
  logic [TENANT_W-1:0] tenant;
  logic [APB_ADDR_W-1:0] tenant_offset;
  logic [COUNTER_IDX_W-1:0] counter_idx;
  logic counter_high_word;

  assign aligned = (i_paddr[1:0] == 2'b00);
  assign tenant_offset = {10'd0, i_paddr[5:0]};

  always_comb begin
    area = AREA_NONE;
    tenant = '0;
    counter_idx = '0;
    counter_high_word = i_paddr[2];
    if (i_paddr <= REG_RELEASE_NEXT) begin
      // 0x018 and 0x01C are not part of the map
      if (i_paddr[15:2] != 14'h006 && i_paddr[15:2] != 14'h007) begin
        area = AREA_GLOBAL;
      end
    end else if (i_paddr >= TENANT_BASE &&
                 i_paddr < TENANT_BASE + TENANT_STRIDE * APB_ADDR_W'(NUM_TENANTS)) begin
      area   = AREA_TENANT;
      tenant = i_paddr[7:6];
    end else if (i_paddr >= COUNTER_BASE &&
                 i_paddr < COUNTER_BASE + COUNTER_STRIDE * APB_ADDR_W'(NUM_TENANTS)) begin
      tenant = i_paddr[10:9];
      counter_idx = i_paddr[7:3];
      if (i_paddr[8:3] < 6'(NUM_COUNTERS)) begin
        area = AREA_COUNTER;
      end
    end
  end

  assign mapped = aligned && (area != AREA_NONE);

  // Counter bank
  logic [APB_DATA_W-1:0] counter_low;
  logic [APB_DATA_W-1:0] counter_high;
  logic counter_carry;

  imc_regs_counters u_counters (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_inc       (i_cnt_inc),
      .i_inc_second(i_cnt_inc_second),
      .i_tenant    (tenant),
      .i_counter   (counter_idx),
      .o_low       (counter_low),
      .o_high      (counter_high),
      .o_high_carry(counter_carry)
  );

  // Command sequencer
  logic setup;
  logic access;
  logic write_access;
  logic read_access;
  logic ctrl_write;
  logic init_busy;
  logic restore_busy;
  logic flush_busy;
  logic ready;
  logic restore_err;
  logic init_done;
  logic restore_done;
  logic flush_done;

  assign setup = i_psel && !i_penable;
  assign access = i_psel && i_penable;
  assign write_access = access && i_pwrite && mapped && !error_r;
  assign read_access = access && !i_pwrite && mapped && !error_r;
  assign ctrl_write = write_access && (i_paddr == REG_CTRL);

  imc_regs_cmd u_cmd (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_init               (ctrl_write && i_pwdata[CTRL_INIT] && !i_release_busy),
      .i_restore            (ctrl_write && i_pwdata[CTRL_RESTORE] && !i_release_busy),
      .i_flush              (ctrl_write && i_pwdata[CTRL_FLUSH]),
      .i_resume             (ctrl_write && i_pwdata[CTRL_RESUME]),
      .o_xlat_init_start    (o_xlat_init_start),
      .i_xlat_init_done     (i_xlat_init_done),
      .o_alloc_init_start   (o_alloc_init_start),
      .i_alloc_init_done    (i_alloc_init_done),
      .i_alloc_fenced       (i_alloc_fenced),
      .o_alloc_restore_start(o_alloc_restore_start),
      .i_alloc_restore_done (i_alloc_restore_done),
      .i_alloc_restore_err  (i_alloc_restore_err),
      .o_xlat_flush_start   (o_xlat_flush_start),
      .i_xlat_flush_done    (i_xlat_flush_done),
      .o_alloc_flush_start  (o_alloc_flush_start),
      .i_alloc_flush_done   (i_alloc_flush_done),
      .o_job_pause          (o_job_pause),
      .i_migrate_idle       (i_migrate_idle),
      .i_alloc_idle         (i_alloc_idle),
      .o_init_busy          (init_busy),
      .o_restore_busy       (restore_busy),
      .o_flush_busy         (flush_busy),
      .o_ready              (ready),
      .o_restore_err        (restore_err),
      .o_init_done          (init_done),
      .o_restore_done       (restore_done),
      .o_flush_done         (flush_done)
  );

  // Read data
  logic [APB_DATA_W-1:0] status;
  logic [APB_DATA_W-1:0] wmark_status;
  logic [APB_DATA_W-1:0] read_value;
  logic [USAGE_W-33:0] wide_high;
  logic wide_low_read;

  always_comb begin
    status = '0;
    status[STATUS_INIT_BUSY] = init_busy;
    status[STATUS_FLUSH_BUSY] = flush_busy;
    status[STATUS_RESTORE_BUSY] = restore_busy;
    status[STATUS_READY] = ready;
    status[STATUS_JOBS_PAUSED] = o_job_pause;
    status[STATUS_META_ERR] = meta_err_r;
    status[STATUS_MIG_ERR] = mig_err_r;
    status[STATUS_RESTORE_ERR] = restore_err;
    status[STATUS_IDLE] = i_block_idle;
    status[STATUS_SCAN_BUSY] = i_scan_busy;
    status[STATUS_RELEASE_BUSY] = i_release_busy;
    status[STATUS_RELEASE_DONE] = i_release_done;
    status[STATUS_RELEASE_ERR] = i_release_err;
    status[STATUS_ALLOC_FENCED] = i_alloc_fenced;
  end

  always_comb begin
    wmark_status = '0;
    wmark_status[WMARK_LOW_SPACE] = low_space_r;
    wmark_status[WMARK_USAGE_OVER+:NUM_TENANTS] = usage_over_r;
  end

  // High bits of the 36-bit figures that a low-word read latches
  always_comb begin
    wide_high = i_usage[tenant][USAGE_W-1:32];
    if (tenant_offset == TREG_CHUNK_BYTES_LO) begin
      wide_high = i_chunk_bytes[tenant][USAGE_W-1:32];
    end
  end

  assign wide_low_read = (area == AREA_TENANT) &&
                         (tenant_offset == TREG_USAGE_LO || tenant_offset == TREG_CHUNK_BYTES_LO);

  always_comb begin
    read_value = '0;
    case (area)
      AREA_GLOBAL: begin
        case (i_paddr)
          REG_ID: read_value = ID_VALUE;
          REG_STATUS: read_value = status;
          REG_IRQ_STATUS: read_value = APB_DATA_W'(irq_status_r);
          REG_IRQ_ENABLE: read_value = APB_DATA_W'(irq_enable_r);
          REG_TENANT_EN: read_value = APB_DATA_W'(tenant_en_r);
          REG_MAP_BASE: read_value = APB_DATA_W'(map_base_r);
          REG_REC_BASE: read_value = APB_DATA_W'(rec_base_r);
          REG_CTRL_BASE: read_value = APB_DATA_W'(ctrl_base_r);
          REG_DATA_BASE: read_value = APB_DATA_W'(data_base_r);
          REG_DATA_LIMIT: read_value = APB_DATA_W'(data_limit_r);
          REG_BG_SHARE: read_value = APB_DATA_W'(bg_share_r);
          REG_EPOCH_CYCLES: read_value = epoch_cycles_r;
          REG_EPOCH_COUNT: read_value = epoch_count_r;
          REG_EPOCH_SKIPPED: read_value = epoch_skipped_r;
          REG_FREE_WMARK_LO: read_value = free_wmark_r[31:0];
          REG_FREE_WMARK_HI: read_value = APB_DATA_W'(free_wmark_r[DRAM_ADDR_W:32]);
          REG_WMARK_STATUS: read_value = wmark_status;
          REG_RELEASE_TENANT: read_value = APB_DATA_W'(release_tenant_r);
          REG_RELEASE_FIRST: read_value = APB_DATA_W'(release_first_r);
          REG_RELEASE_LIMIT: read_value = APB_DATA_W'(release_limit_r);
          REG_RELEASE_NEXT: read_value = APB_DATA_W'(i_release_next);
          default: read_value = '0;
        endcase
      end
      AREA_TENANT: begin
        case (tenant_offset)
          TREG_PART_BASE: read_value = APB_DATA_W'(part_base_r[tenant]);
          TREG_PART_LIMIT: read_value = APB_DATA_W'(part_limit_r[tenant]);
          TREG_WEIGHT: read_value = APB_DATA_W'(weight_r[tenant]);
          TREG_WAY_MASK: read_value = APB_DATA_W'(way_mask_r[tenant]);
          TREG_SHARED_TRK_CAP: read_value = APB_DATA_W'(trk_cap_r[tenant]);
          TREG_QUOTA_LO: read_value = quota_r[tenant][31:0];
          TREG_QUOTA_HI: read_value = APB_DATA_W'(quota_r[tenant][USAGE_W-1:32]);
          TREG_USAGE_LO: read_value = i_usage[tenant][31:0];
          TREG_USAGE_HI: read_value = APB_DATA_W'(wide_high_r);
          TREG_CHUNK_BYTES_LO: read_value = i_chunk_bytes[tenant][31:0];
          TREG_CHUNK_BYTES_HI: read_value = APB_DATA_W'(wide_high_r);
          TREG_USAGE_WMARK_LO: read_value = usage_wmark_r[tenant][31:0];
          TREG_USAGE_WMARK_HI: read_value = APB_DATA_W'(usage_wmark_r[tenant][USAGE_W-1:32]);
          TREG_DEMOTE_TOKENS: read_value = APB_DATA_W'(demote_tokens_r[tenant]);
          TREG_TOKENS_LEFT: read_value = APB_DATA_W'(i_tokens_left[tenant]);
          default: read_value = '0;
        endcase
      end
      AREA_COUNTER: begin
        read_value = counter_high_word ? counter_high_r : counter_low;
      end
      default: read_value = '0;
    endcase
  end

  // The error flag leaves reset set, so an access whose setup phase fell in reset ends with
  // PSLVERR and no effect in the first cycle after it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rdata_r <= '0;
      error_r <= 1'b1;
      counter_high_setup_r <= '0;
      counter_carry_setup_r <= 1'b0;
      wide_high_setup_r <= '0;
    end else if (setup) begin
      rdata_r <= read_value;
      error_r <= !mapped;
      counter_high_setup_r <= counter_high;
      counter_carry_setup_r <= counter_carry;
      wide_high_setup_r <= wide_high;
    end
  end

  // Likewise for USAGE and CHUNK_BYTES, whose high words return the bits latched by the last
  // low-word read of either
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wide_high_r <= '0;
    end else if (read_access && wide_low_read) begin
      wide_high_r <= wide_high_setup_r;
    end
  end

  // The high word seen at the setup phase of a low-word read is kept for the next
  // read of the high word. Its pending carry is added in the access phase, to keep the
  // add off the address decode.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      counter_high_r <= '0;
    end else if (read_access && area == AREA_COUNTER && !counter_high_word) begin
      counter_high_r <= counter_high_setup_r + APB_DATA_W'(counter_carry_setup_r);
    end
  end

  assign o_prdata  = rdata_r;
  assign o_pready  = i_rst_n;
  assign o_pslverr = access && error_r;

  // Register writes
  logic [APB_DATA_W-1:0] wdata;
  assign wdata = i_pwdata;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_enable_r <= '0;
      tenant_en_r <= '0;
      map_base_r <= MAP_BASE_RESET;
      rec_base_r <= REC_BASE_RESET;
      ctrl_base_r <= CTRL_BASE_RESET;
      data_base_r <= DATA_BASE_RESET;
      data_limit_r <= DATA_LIMIT_RESET;
      bg_share_r <= BG_SHARE_RESET;
      part_base_r <= '0;
      part_limit_r <= '0;
      weight_r <= {NUM_TENANTS{WEIGHT_RESET}};
      way_mask_r <= '0;
      trk_cap_r <= {NUM_TENANTS{TRK_CAP_RESET}};
      quota_r <= '0;
      usage_wmark_r <= '0;
      free_wmark_r <= '0;
      epoch_cycles_r <= '0;
      demote_tokens_r <= {NUM_TENANTS{DEMOTE_TOKENS_RESET}};
      release_tenant_r <= '0;
      release_first_r <= '0;
      release_limit_r <= '0;
    end else if (write_access) begin
      if (area == AREA_GLOBAL) begin
        case (i_paddr)
          REG_IRQ_ENABLE: irq_enable_r <= wdata[NUM_IRQS-1:0];
          REG_TENANT_EN: tenant_en_r <= wdata[NUM_TENANTS-1:0];
          REG_MAP_BASE: map_base_r <= wdata[PAGE_W-1:0];
          REG_REC_BASE: rec_base_r <= wdata[PAGE_W-1:0];
          REG_CTRL_BASE: ctrl_base_r <= wdata[PAGE_W-1:0];
          REG_DATA_BASE: data_base_r <= wdata[PAGE_W-1:0];
          REG_DATA_LIMIT: begin
            data_limit_r <= (wdata[LIMIT_W-1:0] > DATA_LIMIT_RESET) ?
                DATA_LIMIT_RESET : wdata[LIMIT_W-1:0];
          end
          REG_BG_SHARE: begin
            bg_share_r <= (wdata[BG_SHARE_W-1:0] < BG_SHARE_MIN) ?
                BG_SHARE_MIN : wdata[BG_SHARE_W-1:0];
          end
          REG_EPOCH_CYCLES: epoch_cycles_r <= wdata;
          REG_FREE_WMARK_LO: free_wmark_r[31:0] <= wdata;
          REG_FREE_WMARK_HI: free_wmark_r[DRAM_ADDR_W:32] <= wdata[DRAM_ADDR_W-32:0];
          REG_RELEASE_TENANT: release_tenant_r <= wdata[TENANT_W-1:0];
          REG_RELEASE_FIRST: release_first_r <= wdata[HPN_W-1:0];
          REG_RELEASE_LIMIT: release_limit_r <= wdata[HPN_W-1:0];
          default: ;
        endcase
      end
      if (area == AREA_TENANT) begin
        case (tenant_offset)
          TREG_PART_BASE: part_base_r[tenant] <= wdata[HPN_W-1:0];
          TREG_PART_LIMIT: part_limit_r[tenant] <= wdata[HPN_W-1:0];
          TREG_WEIGHT: weight_r[tenant] <= wdata[WEIGHT_W-1:0];
          TREG_WAY_MASK: way_mask_r[tenant] <= wdata[CACHE_WAYS-1:0];
          TREG_SHARED_TRK_CAP: begin
            trk_cap_r[tenant] <= (wdata[TRK_CAP_W-1:0] > TRK_CAP_MAX) ?
                TRK_CAP_MAX : wdata[TRK_CAP_W-1:0];
          end
          TREG_QUOTA_LO: quota_r[tenant][31:0] <= wdata;
          TREG_QUOTA_HI: quota_r[tenant][USAGE_W-1:32] <= wdata[USAGE_W-33:0];
          TREG_USAGE_WMARK_LO: usage_wmark_r[tenant][31:0] <= wdata;
          TREG_USAGE_WMARK_HI: usage_wmark_r[tenant][USAGE_W-1:32] <= wdata[USAGE_W-33:0];
          TREG_DEMOTE_TOKENS: demote_tokens_r[tenant] <= wdata[TOKEN_W-1:0];
          default: ;
        endcase
      end
    end
  end

  // Epochs. The command takes no time of its own, so it is passed on whatever else runs, and
  // the scanner skips it while the jobs are paused.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_epoch_cmd <= 1'b0;
      epoch_count_r <= '0;
      epoch_skipped_r <= '0;
    end else begin
      o_epoch_cmd <= ctrl_write && i_pwdata[CTRL_EPOCH];
      epoch_count_r <= epoch_count_r + 32'(i_epoch_started);
      epoch_skipped_r <= epoch_skipped_r + 32'(i_epoch_skipped);
    end
  end

  // The bits marked before an INIT or RESTORE say nothing about the pages after it
  assign o_bits_unknown = o_alloc_init_start || o_alloc_restore_start;

  // Sticky errors and interrupt
  logic [NUM_IRQS-1:0] irq_set;
  logic [NUM_IRQS-1:0] irq_clear;

  always_comb begin
    irq_set = '0;
    irq_set[IRQ_META_ERR] = i_meta_err;
    irq_set[IRQ_MIG_ERR] = i_mig_err;
    // The watermark bits are set as their condition starts, so a clear holds while it lasts
    irq_set[IRQ_LOW_SPACE] = i_low_space && !low_space_r;
    irq_set[IRQ_USAGE_WMARK] = (i_usage_over & ~usage_over_r) != '0;
    irq_set[IRQ_FLUSH_DONE] = flush_done;
    irq_set[IRQ_INIT_DONE] = init_done;
    irq_set[IRQ_RESTORE_DONE] = restore_done;
    irq_set[IRQ_RELEASE_DONE] = i_release_irq;
    irq_set[IRQ_ALLOC_FENCE] = i_alloc_fenced && !fenced_r;
    irq_clear = (write_access && i_paddr == REG_IRQ_STATUS) ? wdata[NUM_IRQS-1:0] : '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      meta_err_r <= 1'b0;
      mig_err_r <= 1'b0;
      low_space_r <= 1'b0;
      fenced_r <= 1'b0;
      usage_over_r <= '0;
      o_irq <= 1'b0;
    end else begin
      low_space_r <= i_low_space;
      fenced_r <= i_alloc_fenced;
      usage_over_r <= i_usage_over;
      irq_status_r <= (irq_status_r & ~irq_clear) | irq_set;
      meta_err_r <= meta_err_r || i_meta_err;
      mig_err_r <= mig_err_r || i_mig_err;
      o_irq <= ((irq_status_r & irq_enable_r) != '0);
    end
  end

  // Outputs
  // DATA_LIMIT reads back up to 0x800000, one past the last page, but the port holds
  // page numbers below that only, so the top value leaves out the last page.
  assign o_tenant_en = tenant_en_r & {NUM_TENANTS{ready}};
  assign o_part_base = part_base_r;
  assign o_part_limit = part_limit_r;
  assign o_weight = weight_r;
  assign o_way_mask = way_mask_r;
  assign o_quota = quota_r;
  assign o_usage_wmark = usage_wmark_r;
  assign o_free_wmark = free_wmark_r;
  assign o_map_base = map_base_r;
  assign o_rec_base = rec_base_r;
  assign o_ctrl_base = ctrl_base_r;
  assign o_data_base = data_base_r;
  assign o_data_limit = data_limit_r;
  assign o_bg_share = bg_share_r;
  assign o_epoch_cycles = epoch_cycles_r;
  assign o_demote_tokens = demote_tokens_r;

  // The release is checked in the cycle of the CTRL write. INIT and RESTORE start in the next
  // cycle and would clear READY under it, so a release written with either is refused.
  assign o_release_cmd = ctrl_write && i_pwdata[CTRL_RELEASE];
  assign o_release_refuse = i_pwdata[CTRL_INIT] || i_pwdata[CTRL_RESTORE] || init_busy ||
      restore_busy;
  assign o_release_tenant = release_tenant_r;
  assign o_release_first = release_first_r;
  assign o_release_limit = release_limit_r;

  always_comb begin
    for (int index = 0; index < NUM_TENANTS; index++) begin
      o_shared_trk_cap[index] = trk_cap_r[index];
    end
  end

  // The low-space condition comes from the allocator, which counts whole free frames
  logic unused_free_bytes;
  assign unused_free_bytes = ^i_free_bytes;

  // Assertions
  a_share_floor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bg_share_r >= BG_SHARE_MIN);
  a_trk_cap_ceiling :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    trk_cap_r[0] <= TRK_CAP_MAX && trk_cap_r[1] <= TRK_CAP_MAX &&
    trk_cap_r[2] <= TRK_CAP_MAX && trk_cap_r[3] <= TRK_CAP_MAX);
  a_no_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_pready);
  a_access_after_reset_refused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      i_rst_n
  ) && access |-> o_pslverr && !write_access && !read_access);
  a_enable_needs_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tenant_en != '0 |-> ready);

endmodule
