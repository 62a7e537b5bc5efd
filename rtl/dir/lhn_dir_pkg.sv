// Directory row layout and the types shared by the directory pipeline stages
package lhn_dir_pkg;

  import lhn_cfg_pkg::*;
  import lhn_pkg::*;

  // entry and row widths
  localparam int STATE_W = 2;
  localparam int ENTRY_W = TAG_W + STATE_W + PRESENCE_W;
  localparam int ENTRY_CHECK_W = lhn_secded_pkg::check_width(ENTRY_W);
  localparam int PLRU_CHECK_W = lhn_secded_pkg::check_width(PLRU_W);
  localparam int ROW_ADDR_W = SET_W - BANK_W;
  localparam int SYNDROME_W = 8;

  // A way that failed decode is written back with these check bits inverted, so it
  // keeps reading as a double error instead of becoming a valid-looking entry.
  localparam logic [ENTRY_CHECK_W-1:0] CHECK_POISON = ENTRY_CHECK_W'(2'b11);

  typedef logic [PLRU_W-1:0] plru_t;
  typedef logic [ROW_ADDR_W-1:0] row_addr_t;
  typedef logic [SYNDROME_W-1:0] syndrome_t;

  typedef struct packed {
    tag_t       tag;
    dir_state_e state;
    presence_t  presence;
  } dir_entry_t;

  typedef struct packed {
    logic [ENTRY_CHECK_W-1:0] check;
    dir_entry_t               entry;
  } dir_entry_code_t;

  // RAM word: sixteen coded entries, then the coded pLRU field
  typedef struct packed {
    logic [PLRU_CHECK_W-1:0]    plru_check;
    plru_t                      plru;
    dir_entry_code_t [WAYS-1:0] ways;
  } dir_ram_row_t;

  // Row in flight after correction; bad marks ways that failed decode
  typedef struct packed {
    way_vec_t              bad;
    plru_t                 plru;
    dir_entry_t [WAYS-1:0] ways;
  } dir_row_t;

  localparam int RAM_ROW_W = $bits(dir_ram_row_t);

  // Where a lookup takes its row from: the RAM, or the new row of the lookup
  // one, two or three places ahead of it
  typedef enum logic [1:0] {
    ROW_FROM_RAM    = 2'd0,
    ROW_FROM_AHEAD1 = 2'd1,
    ROW_FROM_AHEAD2 = 2'd2,
    ROW_FROM_AHEAD3 = 2'd3
  } row_source_e;

  // presence field updates
  typedef enum logic [2:0] {
    PRES_KEEP   = 3'd0,
    PRES_ONLY   = 3'd1,
    PRES_ADD    = 3'd2,
    PRES_REMOVE = 3'd3,
    PRES_CLEAR  = 3'd4
  } pres_op_e;

  // Most severe ECC finding of one row read
  typedef struct packed {
    logic      valid;
    logic      uncorrectable;
    logic      plru;
    way_t      way;
    syndrome_t syndrome;
  } dir_ecc_report_t;

  // Entries moved to the victim buffer by the lookups ahead in a bypass chain.
  // A lookup whose D3 comes four or more cycles after the evicting D3 ran its
  // victim-buffer check after the entry was written, so a carried victim is
  // dropped at that age and three slots always suffice.
  localparam int CARRY = 3;
  localparam int CARRY_AGE_W = 2;
  localparam logic [CARRY_AGE_W-1:0] CARRY_LAST_AGE = 2'd3;

  typedef struct packed {
    logic                   valid;
    logic [CARRY_AGE_W-1:0] age;
    tag_t                   tag;
    victim_t                index;
  } carry_t;

  typedef carry_t [CARRY-1:0] carry_list_t;

  // One cycle older, dropping what no later lookup can need
  function automatic carry_list_t carry_age(carry_list_t carry);
    carry_list_t aged;
    aged = carry;
    for (int slot = 0; slot < CARRY; slot++) begin
      aged[slot].valid = carry[slot].valid && (carry[slot].age != CARRY_LAST_AGE);
      aged[slot].age   = carry[slot].age + CARRY_AGE_W'(1);
    end
    return aged;
  endfunction

  // Work types in the pipeline. A clear rewrites the disabled ways of a
  // broadcast set and has no result.
  typedef enum logic [1:0] {
    WORK_LOOKUP = 2'd0,
    WORK_CLEAR  = 2'd1,
    WORK_SCRUB  = 2'd2
  } dir_work_e;

  function automatic row_addr_t set_row(set_t set);
    return row_addr_t'(set >> BANK_W);
  endfunction

  function automatic line_t tag_line(tag_t tag, set_t set);
    return {tag[TAG_W-1-:TAG_HIGH_W], set, tag[INTERLEAVE_W-1:0]};
  endfunction

  // A row taken from the lookup three places ahead reuses the RAM word register,
  // with the bad flags carried in the low check bit of each way.
  function automatic dir_ram_row_t pack_ahead_row(dir_row_t row);
    dir_ram_row_t packed_row;
    packed_row.plru_check = '0;
    packed_row.plru = row.plru;
    for (int way = 0; way < WAYS; way++) begin
      packed_row.ways[way].entry = row.ways[way];
      packed_row.ways[way].check = ENTRY_CHECK_W'(row.bad[way]);
    end
    return packed_row;
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  // the check fields carry only the bad flags here
  function automatic dir_row_t unpack_ahead_row(dir_ram_row_t packed_row);
    dir_row_t row;
    row.plru = packed_row.plru;
    for (int way = 0; way < WAYS; way++) begin
      row.ways[way] = packed_row.ways[way].entry;
      row.bad[way]  = packed_row.ways[way].check[0];
    end
    return row;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

endpackage
