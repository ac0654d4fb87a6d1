// Types shared by the migration engine's modules
package imc_migrate_pkg;
  import imc_pkg::*;

  localparam int QUEUE_DEPTH = 8;
  localparam int QUEUE_W = 3;
  localparam int DEMOTE_ENTRIES_MAX = 4;
  localparam int ENC_TAG_W = 8;

  // Buffer rows: the page in rows 0 to 63, staging for stored words and packed beats above
  localparam int BUF_ROWS = 2 * LINES_PER_PAGE;
  localparam int ROW_W = LINE_W + 1;
  localparam int STAGE_BASE = LINES_PER_PAGE;
  localparam int BLOCK_W = 2;

  // Longest stored block in beats (a raw block)
  localparam int BLOCK_BEATS_W = 5;

  // Parked request as kept while it waits for its job
  typedef struct packed {
    logic [TENANT_W-1:0] tenant;
    logic write;
    logic [LINE_W-1:0] first_line;
    logic [LINE_W-1:0] last_line;
    logic [BUF_W-1:0] buf_base;
    logic [TRK_W-1:0] next;
  } park_info_t;

  // Job failure causes; an abandon is a demotion that gives up without an error
  typedef enum logic [1:0] {
    FAIL_NONE    = 2'd0,
    FAIL_MEMORY  = 2'd1,
    FAIL_SPACE   = 2'd2,
    FAIL_ABANDON = 2'd3
  } fail_cause_e;

  // Layout picked for the new page content
  typedef struct packed {
    logic zero_page;
    slot_size_e slot_size;
    chunk_class_e cclass;
    logic [EXC_COUNT_W-1:0] exc_cap;
    logic [EXC_COUNT_W-1:0] exc_count;
    logic [MAX_EXC-1:0][LINE_W-1:0] exc_line;
    logic [LINES_PER_PAGE-1:0] zero_map;
  } layout_t;

  // One burst run of the staging writer: a chunk written from consecutive staging rows
  typedef struct packed {
    logic [CHUNK_PTR_W-1:0] ptr;
    logic [LINE_W:0] beats;
    logic [ROW_W-1:0] row;
  } segment_t;

  // Job events counted once per job, at its release
  typedef struct packed {
    logic promotion;
    logic promo_skipped;
    logic demotion;
    logic demo_abandoned;
    logic relayout;
    logic job_error;
    logic released;
    logic release_end;
  } job_events_t;

  // Memory context of a job read: the buffer row of its first beat
  function automatic logic [MEM_CTX_W-1:0] read_ctx(input logic [JOB_W-1:0] job,
                                                    input logic [ROW_W-1:0] row);
    return {job, {(MEM_CTX_W - JOB_W - ROW_W) {1'b0}}, row};
  endfunction

  // Beats of the slot area for a slot size
  function automatic logic [LINE_W:0] slot_beats(input slot_size_e size);
    case (size)
      SLOT_16: return 7'd16;
      SLOT_32: return 7'd32;
      SLOT_64: return 7'd64;
      default: return 7'd0;
    endcase
  endfunction

  // Smallest class holding a number of 64 B beats (1 to 64)
  function automatic chunk_class_e class_for_beats(input logic [LINE_W:0] beats);
    if (beats <= 7'd1) return CHUNK_64B;
    if (beats <= 7'd2) return CHUNK_128B;
    if (beats <= 7'd4) return CHUNK_256B;
    if (beats <= 7'd8) return CHUNK_512B;
    if (beats <= 7'd16) return CHUNK_1KB;
    if (beats <= 7'd32) return CHUNK_2KB;
    return CHUNK_4KB;
  endfunction

  // Stored words of a cold block of a valid length (0, 1 to 512, 1,024)
  function automatic logic [BLOCK_BEATS_W-1:0] cold_beats(input logic [BLOCK_LEN_W-1:0] len);
    return BLOCK_BEATS_W'((len + 11'd63) >> 6);
  endfunction

  function automatic logic cold_len_valid(input logic [BLOCK_LEN_W-1:0] len);
    return (len <= 11'd512) || (len == 11'd1024);
  endfunction

  // Bytes of the chunk that holds a cold block, 0 for a block without one
  function automatic logic [12:0] cold_chunk_bytes(input logic [BLOCK_LEN_W-1:0] len);
    if (len == '0) return '0;
    return class_bytes(class_for_beats(7'(cold_beats(len))));
  endfunction

endpackage
