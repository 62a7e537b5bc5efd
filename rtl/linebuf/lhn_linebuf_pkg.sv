// Line buffer byte ranks, codeword layout and pipeline records
package lhn_linebuf_pkg;

  import lhn_pkg::*;

  // SECDED per 64-bit word
  localparam int WORD_W = 64;
  localparam int WORDS = BEAT_W / WORD_W;
  localparam int WORD_BYTES = WORD_W / 8;
  localparam int WORD_IDX_W = $clog2(WORDS);
  localparam int WORD_CHECK_W = lhn_secded_pkg::check_width(WORD_W);
  localparam int CODE_W = BEAT_W + WORDS * WORD_CHECK_W;

  // Output message slots, enough for one send every two cycles
  localparam int DOUT_SLOTS = 3;

  // Who wrote a byte last. A byte takes a new source only if its rank is not lower.
  typedef enum logic [1:0] {
    RANK_NONE   = 2'd0,
    RANK_MEMORY = 2'd1,
    RANK_SNOOP  = 2'd2,
    RANK_WRITE  = 2'd3
  } rank_e;

  typedef rank_e [BEAT_BYTES-1:0] beat_rank_t;
  typedef logic [WORDS-1:0] word_vec_t;
  typedef logic [WORD_IDX_W-1:0] word_idx_t;
  typedef logic [WORD_CHECK_W-1:0] syndrome_t;

  // Where the old beat comes from when a younger access meets an older write of the
  // same line that has not reached the RAM yet
  typedef enum logic [1:0] {
    FWD_RAM  = 2'd0,
    FWD_M2   = 2'd1,
    FWD_M3   = 2'd2,
    FWD_LATE = 2'd3
  } fwd_e;

  // Beat write on its way to the RAM
  typedef struct packed {
    owner_t     line;
    beat_data_t data;
    beat_mask_t take_new;
    word_vec_t  keep_words;
    logic       merge;
  } wr_op_t;

  // Send header carried along the read
  typedef struct packed {
    owner_t line;
    agent_t dest;
    txn_t   txn;
    owner_t home_id;
    grant_e grant;
    logic   poison;
  } send_head_t;

  // Two-beat line waiting for egress
  typedef struct packed {
    send_head_t             head;
    logic [BEATS-1:0]       poison;
    beat_data_t [BEATS-1:0] data;
  } dout_line_t;

endpackage
