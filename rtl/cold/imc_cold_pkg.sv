// Types and constants of the cold codec
package imc_cold_pkg;

  // Block geometry
  localparam int NUM_LANES = 4;
  localparam int WORD_W = 512;
  localparam int WORD_BYTES = 64;
  localparam int BLOCK_BYTES = 1024;
  localparam int BLOCK_WORDS = 16;
  localparam int WORD_IDX_W = 4;
  localparam int POS_W = 10;
  localparam int LEN_W = 11;
  localparam int COUNT_W = 12;

  // Stored image
  localparam int STORED_MAX = 512;
  localparam int STORED_WORDS = 8;
  localparam int LEN_MAX = 2047;

  // LZ4 block format
  localparam int MIN_MATCH = 4;
  localparam int NIBBLE_MAX = 15;
  localparam int EXT_BYTE_MAX = 255;
  localparam int LAST_LITERALS = 5;
  localparam int MATCH_FLIMIT = 12;
  localparam int MATCH_START_MAX = BLOCK_BYTES - MATCH_FLIMIT;
  localparam int MATCH_END_MAX = BLOCK_BYTES - LAST_LITERALS;

  // Compressor match search
  localparam int HASH_BITS = 10;
  localparam int HASH_ENTRIES = 1 << HASH_BITS;
  localparam int HASH_SLOTS = 8;
  localparam int HASH_SLOT_W = 3;
  localparam int HASH_ROWS = HASH_ENTRIES / HASH_SLOTS;
  localparam int HASH_ROW_W = HASH_BITS - HASH_SLOT_W;
  localparam int PROBE_BYTES = 8;
  localparam int COPY_WORDS = BLOCK_BYTES / 8;
  localparam int COPY_ADDR_W = 7;
  localparam int SEQ_FIFO_DEPTH = 16;
  localparam int LIT_CHUNK_BYTES = 16;
  localparam int LIT_COUNT_W = 5;
  localparam int FINAL_SEQ_POS = MATCH_START_MAX + 1;

  // Decompressor
  localparam int CHUNK_BYTES = 8;
  localparam int CHUNK_COUNT_W = 4;
  localparam int WINDOW_BYTES = 16;
  localparam int HIST_WORDS = BLOCK_BYTES / 8;
  localparam int HIST_ADDR_W = 7;
  localparam int PARSE_BYTES = 16;
  localparam int IN_COUNT_W = 6;
  localparam int OUT_FIFO_DEPTH = 2;

  // Sequence from the match search to the encoder
  typedef struct packed {
    logic last;
    logic [POS_W-1:0] lit_start;
    logic [LEN_W-1:0] lit_len;
    logic [LEN_W-1:0] match_len;
    logic [POS_W-1:0] offset;
  } cmp_seq_t;

  // Output chunk of the decompressor parser
  typedef struct packed {
    logic [CHUNK_COUNT_W-1:0] lit_count;
    logic [CHUNK_BYTES-1:0][7:0] lit_bytes;
    logic [CHUNK_COUNT_W-1:0] match_count;
    logic [LEN_W-1:0] offset;
    logic [LEN_W-1:0] out_pos;
  } dec_chunk_t;

endpackage
