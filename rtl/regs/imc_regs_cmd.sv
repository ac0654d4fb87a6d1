// Command sequencer for INIT, RESTORE and FLUSH. One command runs at a time and a
// command written while another runs is dropped. Every command first pauses the jobs and waits
// for the migration engine and the allocator to go idle, so no job, free or allocator write is
// in flight when the translation cache or the allocator is rebuilt or saved. INIT starts the
// translation cache only once the allocator has closed the saved image. INIT and RESTORE then
// release their own pause, while FLUSH leaves the jobs paused until RESUME.
module imc_regs_cmd
  import imc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic i_init,
    input logic i_restore,
    input logic i_flush,
    input logic i_resume,

    output logic o_xlat_init_start,
    input  logic i_xlat_init_done,
    output logic o_alloc_init_start,
    input  logic i_alloc_init_done,
    input  logic i_alloc_fenced,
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

    output logic o_init_busy,
    output logic o_restore_busy,
    output logic o_flush_busy,
    output logic o_ready,
    output logic o_restore_err,
    output logic o_init_done,
    output logic o_restore_done,
    output logic o_flush_done
);

  // Cycles the pause is held before the idle inputs are trusted, so that a job start
  // already in flight when the pause was raised shows up as busy first.
  localparam int SETTLE_CYCLES = 4;
  localparam int SETTLE_W = $clog2(SETTLE_CYCLES + 1);

  typedef enum logic [2:0] {
    CMD_IDLE,
    CMD_INIT_QUIESCE,
    CMD_INIT,
    CMD_RESTORE_QUIESCE,
    CMD_RESTORE,
    CMD_FLUSH_QUIESCE,
    CMD_FLUSH_XLAT,
    CMD_FLUSH_ALLOC
  } cmd_state_e;

  cmd_state_e state_r;
  logic alloc_done_r;
  logic [SETTLE_W-1:0] settle_r;
  logic quiesce;
  logic quiet;
  logic pause_r;
  logic hold_r;

  assign quiesce = (state_r == CMD_INIT_QUIESCE) || (state_r == CMD_RESTORE_QUIESCE) ||
      (state_r == CMD_FLUSH_QUIESCE);
  assign quiet = (settle_r == SETTLE_W'(SETTLE_CYCLES)) && i_migrate_idle && i_alloc_idle;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= CMD_IDLE;
      alloc_done_r <= 1'b0;
      settle_r <= '0;
      pause_r <= 1'b0;
      hold_r <= 1'b0;
      o_ready <= 1'b0;
      o_restore_err <= 1'b0;
      o_xlat_init_start <= 1'b0;
      o_alloc_init_start <= 1'b0;
      o_alloc_restore_start <= 1'b0;
      o_xlat_flush_start <= 1'b0;
      o_alloc_flush_start <= 1'b0;
      o_init_done <= 1'b0;
      o_restore_done <= 1'b0;
      o_flush_done <= 1'b0;
    end else begin
      o_xlat_init_start <= 1'b0;
      o_alloc_init_start <= 1'b0;
      o_alloc_restore_start <= 1'b0;
      o_xlat_flush_start <= 1'b0;
      o_alloc_flush_start <= 1'b0;
      o_init_done <= 1'b0;
      o_restore_done <= 1'b0;
      o_flush_done <= 1'b0;

      if (quiesce && settle_r != SETTLE_W'(SETTLE_CYCLES)) begin
        settle_r <= settle_r + 1'b1;
      end

      case (state_r)
        CMD_IDLE: begin
          settle_r <= '0;
          if (i_init) begin
            state_r <= CMD_INIT_QUIESCE;
            hold_r <= 1'b1;
            o_ready <= 1'b0;
            o_restore_err <= 1'b0;
          end else if (i_restore) begin
            state_r <= CMD_RESTORE_QUIESCE;
            hold_r <= 1'b1;
            o_ready <= 1'b0;
            o_restore_err <= 1'b0;
          end else if (i_flush) begin
            state_r <= CMD_FLUSH_QUIESCE;
            pause_r <= 1'b1;
          end else if (i_resume) begin
            pause_r <= 1'b0;
          end
        end

        CMD_INIT_QUIESCE: begin
          if (quiet) begin
            state_r <= CMD_INIT;
            alloc_done_r <= 1'b0;
            o_alloc_init_start <= 1'b1;
          end
        end

        // Allocator first. A fence at its done means the close failed, and the mapping table is
        // left alone so that the saved image stays whole.
        CMD_INIT: begin
          if (!alloc_done_r) begin
            if (i_alloc_init_done && i_alloc_fenced) begin
              state_r <= CMD_IDLE;
              hold_r <= 1'b0;
              o_init_done <= 1'b1;
            end else if (i_alloc_init_done) begin
              alloc_done_r <= 1'b1;
              o_xlat_init_start <= 1'b1;
            end
          end else if (i_xlat_init_done) begin
            state_r <= CMD_IDLE;
            hold_r <= 1'b0;
            o_ready <= 1'b1;
            o_init_done <= 1'b1;
          end
        end

        CMD_RESTORE_QUIESCE: begin
          if (quiet) begin
            state_r <= CMD_RESTORE;
            o_alloc_restore_start <= 1'b1;
          end
        end

        CMD_RESTORE: begin
          if (i_alloc_restore_done) begin
            state_r <= CMD_IDLE;
            hold_r <= 1'b0;
            o_ready <= !i_alloc_restore_err;
            o_restore_err <= i_alloc_restore_err;
            o_restore_done <= 1'b1;
          end
        end

        // Flush steps
        CMD_FLUSH_QUIESCE: begin
          if (quiet) begin
            state_r <= CMD_FLUSH_XLAT;
            o_xlat_flush_start <= 1'b1;
          end
        end

        CMD_FLUSH_XLAT: begin
          if (i_xlat_flush_done) begin
            state_r <= CMD_FLUSH_ALLOC;
            o_alloc_flush_start <= 1'b1;
          end
        end

        CMD_FLUSH_ALLOC: begin
          if (i_alloc_flush_done) begin
            state_r <= CMD_IDLE;
            o_flush_done <= 1'b1;
          end
        end

        default: state_r <= CMD_IDLE;
      endcase
    end
  end

  assign o_job_pause = pause_r || hold_r;
  assign o_init_busy = (state_r == CMD_INIT_QUIESCE) || (state_r == CMD_INIT);
  assign o_restore_busy = (state_r == CMD_RESTORE_QUIESCE) || (state_r == CMD_RESTORE);
  assign o_flush_busy = (state_r == CMD_FLUSH_QUIESCE) || (state_r == CMD_FLUSH_XLAT) ||
      (state_r == CMD_FLUSH_ALLOC);

  // Assertions
  a_pause_during_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_init_busy || o_restore_busy || o_flush_busy |-> o_job_pause);
  a_flush_after_quiesce :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      o_xlat_flush_start
  ) |-> $past(
      i_migrate_idle && i_alloc_idle
  ));
  a_init_after_quiesce :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_alloc_init_start || o_alloc_restore_start |-> $past(
      i_migrate_idle && i_alloc_idle && o_job_pause
  ));
  a_xlat_init_after_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_xlat_init_start |-> $past(
      i_alloc_init_done && !i_alloc_fenced && state_r == CMD_INIT
  ));
  a_ready_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_init_busy || o_restore_busy |-> !o_ready);
  a_one_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_init_busy, o_restore_busy, o_flush_busy}
  ));
  a_hold_only_in_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    hold_r |-> o_init_busy || o_restore_busy || $past(
      o_init_busy || o_restore_busy
  ));

endmodule
