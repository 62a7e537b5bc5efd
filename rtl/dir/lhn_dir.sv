// Snoop-filter directory pipeline, one lookup per cycle over full set rows in four
// one-port banks: D0 reads, D1 takes the RAM word, D2 corrects it, D3 decides and
// D4 encodes, writes the row back and hands out the result and snoop job. A lookup
// whose set matches one of the three lookups ahead skips the read and takes the
// newest of their new rows, and each older lookup then leaves its write to the
// younger one, so a same-set burst never blocks its own bank. A miss in a full set
// moves the victim's entry to the victim buffer at D4, and the row carries that
// victim to younger lookups of the set. Sets with disabled ways are kept in the
// broadcast-set table. After reset an init walk writes every row invalid in all
// banks at once.

module lhn_dir
  import lhn_cfg_pkg::*;
  import lhn_pkg::*;
  import lhn_dir_pkg::*;
(
    input logic clk,
    input logic rst_n,

    output logic dir_init_done,

    // lookups from the tracker
    input  logic                    trk_dir_lookup_valid,
    output logic                    dir_trk_lookup_ready,
    input  dir_lookup_t             trk_dir_lookup,
    output logic        [BANKS-1:0] dir_trk_bank_free,
    output set_t                    dir_trk_busy_set,
    input  way_vec_t                trk_dir_busy_ways,

    // victim buffer
    input  victim_vec_t                vic_dir_valid,
    input  line_t       [VICTIMS-1:0]  vic_dir_line,
    input  victim_vec_t                vic_dir_free,
    input  logic                       vic_dir_waiting,
    input  victim_vec_t                vic_dir_held,
    input  owner_t      [VICTIMS-1:0]  vic_dir_held_owner,
    output logic                       dir_vic_alloc_valid,
    output vic_alloc_t                 dir_vic_alloc,
    output agent_t                     dir_vic_alloc_agent,

    // results at D4
    output logic        dir_trk_result_valid,
    output dir_result_t dir_trk_result,
    output logic        dir_snp_job_valid,
    output snp_job_t    dir_snp_job,

    input agent_vec_t ras_dir_quarantine,

    // broadcast-set table
    output bcast_entry_t [   BCAST_SETS-1:0] dir_ras_bcast,
    output logic                             dir_ras_global_bcast,
    input  logic                             ras_dir_bcast_clear_valid,
    input  logic         [BCAST_INDEX_W-1:0] ras_dir_bcast_clear_index,
    input  logic                             ras_dir_global_clear,

    // patrol scrub, taken in a D0 slot that no lookup wants
    input  logic ras_dir_scrub_valid,
    input  set_t ras_dir_scrub_set,
    output logic dir_ras_scrub_ready,

    output logic       dir_ras_evt_valid,
    output evt_t       dir_ras_evt,
    output evt_count_t dir_ras_evt_count
);

  localparam int AHEAD = 4;
  localparam row_addr_t LAST_ROW = row_addr_t'(ROWS_PER_BANK - 1);

  // Pipeline registers
  logic                  valid_d1;
  dir_work_e             work_d1;
  dir_lookup_t           lookup_d1;
  row_source_e           source_d1;
  logic            [2:0] ahead_d1;
  way_vec_t              touched_d1;

  logic                  valid_d2;
  dir_work_e             work_d2;
  dir_lookup_t           lookup_d2;
  logic                  in_victim_d2;
  victim_t               in_victim_index_d2;
  carry_list_t           carry_d2;
  row_source_e           source_d2;
  logic            [1:0] ahead_d2;
  way_vec_t              busy_d2;
  logic                  superseded_d2;
  dir_ram_row_t          ram_row_d2;

  logic                  valid_d3;
  dir_work_e             work_d3;
  dir_lookup_t           lookup_d3;
  logic                  in_victim_d3;
  victim_t               in_victim_index_d3;
  carry_list_t           carry_d3;
  way_vec_t              ram_bad_d3;
  row_source_e           source_d3;
  way_vec_t              busy_d3;
  logic                  superseded_d3;
  dir_row_t              row_d3;
  logic                  fixed_d3;
  dir_ecc_report_t       report_d3;

  logic                  valid_d4;
  dir_work_e             work_d4;
  dir_result_t           result_d4;
  carry_list_t           carry_d4;
  logic                  evict_d4;
  victim_t               evict_index_d4;
  dir_entry_t            evict_entry_d4;
  way_vec_t              disabled_d4;
  logic                  job_valid_d4;
  snp_job_t              job_d4;
  dir_row_t              row_d4;
  logic                  write_d4;
  logic                  superseded_d4;
  way_vec_t              touched_d4;
  logic                  evt_valid_d4;
  evt_t                  evt_d4;
  evt_count_t            evt_count_d4;

  logic                  init_active;
  row_addr_t             init_row_q;
  logic                  init_last;
  logic      [BANKS-1:0] init_bank_q;

  // D4 write slot
  // The bank written in D4 is also registered as a mask when its lookup leaves D3,
  // so the free banks offered to D0 come straight from flops.
  bank_t                 bank_d4;
  row_addr_t             row_addr_d4;
  logic                  write_now_d4;
  logic      [BANKS-1:0] bank_write_d4;

  assign bank_d4      = set_bank(result_d4.set);
  assign row_addr_d4  = set_row(result_d4.set);
  assign write_now_d4 = valid_d4 && write_d4 && !superseded_d4;

  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_bank_free
    assign dir_trk_bank_free[bank] = !init_bank_q[bank] && !bank_write_d4[bank];
  end

  // D0 source selection
  // A rewrite of a cleared broadcast set goes only in a cycle without a tracker
  // lookup, so a tracker lookup for a free bank is always taken.
  logic                    rewrite_valid;
  set_t                    rewrite_set;
  way_vec_t                rewrite_mask;
  dir_lookup_t             rewrite_lookup;
  logic                    rewrite_fire_d0;
  logic                    lookup_fire_d0;
  dir_lookup_t             scrub_lookup_d0;
  logic                    scrub_fire_d0;
  dir_lookup_t             lookup_d0;
  dir_work_e               work_d0;

  assign rewrite_lookup = '{
          owner: '0,
          op: REQ_EVICT,
          src: '0,
          txn: '0,
          line: line_t'(rewrite_set) << (SET_LSB - LINE_OFFSET_W)
      };

  assign dir_trk_lookup_ready = trk_dir_lookup_valid &&
      dir_trk_bank_free[set_bank(line_set(trk_dir_lookup.line))];
  assign lookup_fire_d0 = trk_dir_lookup_valid && dir_trk_lookup_ready;
  assign rewrite_fire_d0 = rewrite_valid && !trk_dir_lookup_valid &&
      dir_trk_bank_free[set_bank(rewrite_set)];

  // A scrub runs as a lookup whose line only carries the set. It takes a slot that
  // neither a lookup nor a rewrite wants, and only its corrections are written back.
  always_comb begin
    scrub_lookup_d0 = '0;
    scrub_lookup_d0.line[SET_LSB-LINE_OFFSET_W+:$bits(set_t)] = ras_dir_scrub_set;
  end

  assign scrub_fire_d0 = ras_dir_scrub_valid && !trk_dir_lookup_valid && !rewrite_valid &&
      dir_trk_bank_free[set_bank(ras_dir_scrub_set)];
  assign dir_ras_scrub_ready = scrub_fire_d0;

  // The source is picked by the valids, in the order of the fire conditions, so the
  // set compares and the read address do not wait for the free banks. A source that
  // fires is always the one picked.
  always_comb begin
    if (trk_dir_lookup_valid) begin
      lookup_d0 = trk_dir_lookup;
      work_d0   = WORK_LOOKUP;
    end else if (rewrite_valid) begin
      lookup_d0 = rewrite_lookup;
      work_d0   = WORK_CLEAR;
    end else begin
      lookup_d0 = scrub_lookup_d0;
      work_d0   = WORK_SCRUB;
    end
  end

  // D0 set compare and read
  set_t                    lookup_set_d0;
  bank_t                   lookup_bank_d0;
  logic                    fire_d0;
  logic        [AHEAD-1:0] ahead_d0;
  row_source_e             source_d0;
  logic                    read_d0;
  way_vec_t                touched_d0;

  assign lookup_set_d0 = line_set(lookup_d0.line);
  assign lookup_bank_d0 = set_bank(lookup_set_d0);
  assign dir_trk_busy_set = lookup_set_d0;
  assign fire_d0 = lookup_fire_d0 || rewrite_fire_d0 || scrub_fire_d0;

  // Set compare against the four lookups ahead
  assign ahead_d0[0] = valid_d1 && (line_set(lookup_d1.line) == lookup_set_d0);
  assign ahead_d0[1] = valid_d2 && (line_set(lookup_d2.line) == lookup_set_d0);
  assign ahead_d0[2] = valid_d3 && (line_set(lookup_d3.line) == lookup_set_d0);
  assign ahead_d0[3] = valid_d4 && (result_d4.set == lookup_set_d0);

  // The lookup four ahead is in D4 and needs no bypass: either it writes its bank
  // in this cycle, and then no lookup of that bank is offered, or it leaves the
  // RAM row exactly as it read it.
  always_comb begin
    if (ahead_d0[0]) begin
      source_d0 = ROW_FROM_AHEAD1;
    end else if (ahead_d0[1]) begin
      source_d0 = ROW_FROM_AHEAD2;
    end else if (ahead_d0[2]) begin
      source_d0 = ROW_FROM_AHEAD3;
    end else begin
      source_d0 = ROW_FROM_RAM;
    end
  end

  assign read_d0 = fire_d0 && (source_d0 == ROW_FROM_RAM);

  // Ways recorded by older lookups of the set reach the tracker's busy mask only
  // after their result, so each stage adds the way of a matching lookup in D4.
  assign touched_d0 = ahead_d0[3] ? touched_d4 : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_d1 <= 1'b0;
    end else begin
      valid_d1 <= fire_d0;
    end
  end

  always_ff @(posedge clk) begin
    if (fire_d0) begin
      work_d1    <= work_d0;
      lookup_d1  <= lookup_d0;
      source_d1  <= source_d0;
      ahead_d1   <= ahead_d0[2:0];
      touched_d1 <= touched_d0;
    end
  end

  // RAM banks
  // Every bank encodes the D4 row on its own, so no encoder output drives the
  // write pins of all four banks.
  dir_ram_row_t ram_rdata[BANKS];

  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_bank
    logic         write_here;
    logic         read_here;
    logic         ram_en;
    logic         ram_we;
    row_addr_t    ram_addr;
    dir_ram_row_t ram_wdata;

    assign write_here = write_now_d4 && (bank_d4 == bank_t'(bank));
    assign read_here  = read_d0 && (lookup_bank_d0 == bank_t'(bank));
    assign ram_en     = init_bank_q[bank] || write_here || read_here;
    assign ram_we     = init_bank_q[bank] || write_here;

    always_comb begin
      if (init_bank_q[bank]) begin
        ram_addr = init_row_q;
      end else if (write_here) begin
        ram_addr = row_addr_d4;
      end else begin
        ram_addr = set_row(lookup_set_d0);
      end
    end

    lhn_ram_1p #(
        .WIDTH (RAM_ROW_W),
        .DEPTH (ROWS_PER_BANK),
        .RAM_ID(RAM_ID_DIR_BANK0 + bank)
    ) u_ram (
        .clk  (clk),
        .en   (ram_en),
        .we   (ram_we),
        .addr (ram_addr),
        .wdata(ram_wdata),
        .rdata(ram_rdata[bank])
    );

    for (genvar way = 0; way < WAYS; way++) begin : gen_encode
      logic [ENTRY_CHECK_W-1:0] check;

      lhn_secded_enc #(
          .DATA_W(ENTRY_W)
      ) u_enc (
          .data (row_d4.ways[way]),
          .check(check)
      );

      assign ram_wdata.ways[way].entry = row_d4.ways[way];
      assign ram_wdata.ways[way].check = row_d4.bad[way] ? (check ^ CHECK_POISON) : check;
    end

    lhn_secded_enc #(
        .DATA_W(PLRU_W)
    ) u_plru_enc (
        .data (row_d4.plru),
        .check(ram_wdata.plru_check)
    );

    assign ram_wdata.plru = row_d4.plru;
  end

  // D1 victim-buffer check
  victim_vec_t victim_match_d1;
  logic        victim_found_d1;
  // verilator lint_off UNUSEDSIGNAL
  // the index is enough
  victim_vec_t victim_onehot_d1;
  // verilator lint_on UNUSEDSIGNAL
  victim_t     victim_index_d1;

  for (genvar index = 0; index < VICTIMS; index++) begin : gen_victim_check
    assign victim_match_d1[index] = vic_dir_valid[index] && (vic_dir_line[index] == lookup_d1.line);
  end

  lhn_ffs #(
      .N(VICTIMS)
  ) u_victim_check (
      .in    (victim_match_d1),
      .found (victim_found_d1),
      .onehot(victim_onehot_d1),
      .index (victim_index_d1)
  );

  // D1 RAM word
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_d2      <= 1'b0;
      superseded_d2 <= 1'b0;
    end else begin
      valid_d2      <= valid_d1;
      superseded_d2 <= fire_d0 && ahead_d0[0];
    end
  end

  always_ff @(posedge clk) begin
    if (valid_d1) begin
      work_d2 <= work_d1;
      lookup_d2 <= lookup_d1;
      source_d2 <= source_d1;
      in_victim_d2 <= victim_found_d1 && (work_d1 == WORK_LOOKUP);
      in_victim_index_d2 <= victim_index_d1;
      carry_d2 <= (source_d1 == ROW_FROM_AHEAD3) ? carry_age(carry_d4) : '0;
      ahead_d2  <= ahead_d1[1:0];
      busy_d2   <= trk_dir_busy_ways | touched_d1 | (ahead_d1[2] ? touched_d4 : '0);
      if (source_d1 == ROW_FROM_AHEAD3) begin
        ram_row_d2 <= pack_ahead_row(row_d4);
      end else begin
        ram_row_d2 <= ram_rdata[set_bank(line_set(lookup_d1.line))];
      end
    end
  end

  // D2 correction
  dir_row_t        ecc_row_d2;
  logic            ecc_fixed_d2;
  dir_ecc_report_t ecc_report_d2;
  logic            from_ram_d2;

  lhn_dir_ecc u_ecc (
      .ram_row(ram_row_d2),
      .row    (ecc_row_d2),
      .fixed  (ecc_fixed_d2),
      .report (ecc_report_d2)
  );

  assign from_ram_d2 = source_d2 == ROW_FROM_RAM;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_d3      <= 1'b0;
      superseded_d3 <= 1'b0;
    end else begin
      valid_d3      <= valid_d2;
      superseded_d3 <= superseded_d2 || (fire_d0 && ahead_d0[1]);
    end
  end

  // A lookup one place behind its set's last lookup takes that lookup's new row,
  // pLRU, victims and touched way as they enter D4, so D3 works on flops alone
  // and no late bypass select sits in front of the tag compare.
  dir_row_t         row_next_d3;
  carry_list_t      carry_next_d3;
  way_vec_t         touched_next_d3;
  logic             write_next_d3;
  logic [BANKS-1:0] bank_write_d3;

  always_ff @(posedge clk) begin
    if (valid_d2) begin
      work_d3 <= work_d2;
      lookup_d3 <= lookup_d2;
      source_d3 <= source_d2;
      in_victim_d3 <= in_victim_d2;
      in_victim_index_d3 <= in_victim_index_d2;
      ram_bad_d3 <= from_ram_d2 ? ecc_row_d2.bad : '0;
      unique case (source_d2)
        ROW_FROM_AHEAD1: carry_d3 <= carry_next_d3;
        ROW_FROM_AHEAD2: carry_d3 <= carry_age(carry_d4);
        ROW_FROM_AHEAD3: carry_d3 <= carry_age(carry_d2);
        default:         carry_d3 <= '0;
      endcase
      busy_d3 <= busy_d2 | (ahead_d2[1] ? touched_d4 : '0) |
          (ahead_d2[0] ? touched_next_d3 : '0);
      fixed_d3  <= from_ram_d2 && ecc_fixed_d2;
      report_d3 <= from_ram_d2 ? ecc_report_d2 : '0;
      unique case (source_d2)
        ROW_FROM_AHEAD1: row_d3 <= row_next_d3;
        ROW_FROM_AHEAD2: row_d3 <= row_d4;
        ROW_FROM_AHEAD3: row_d3 <= unpack_ahead_row(ram_row_d2);
        default:         row_d3 <= ecc_row_d2;
      endcase
    end
  end

  // D3 decision
  way_vec_t    busy_in_d3;
  victim_vec_t victim_mine_d3;
  victim_vec_t victim_taken_d4;
  victim_vec_t victim_free_d3;
  dir_result_t result_d3;
  logic        job_valid_d3;
  snp_job_t    job_d3;
  dir_row_t    row_new_d3;
  way_vec_t    touched_d3;
  logic        evict_d3;
  victim_t     evict_index_d3;
  dir_entry_t  evict_entry_d3;
  carry_list_t carry_new_d3;
  logic        evt_valid_d3;
  evt_t        evt_d3;
  logic        global_bcast;

  assign busy_in_d3  = busy_d3;

  // Victim entries this lookup may take: the free ones while no full-buffer
  // replay waits, and the one held for it. The entry taken by the lookup in D4
  // is still shown free by the victim engine.
  for (genvar index = 0; index < VICTIMS; index++) begin : gen_victim_free
    assign victim_mine_d3[index] = vic_dir_held[index] &&
        (vic_dir_held_owner[index] == lookup_d3.owner);
  end

  assign victim_taken_d4 = (valid_d4 && evict_d4) ? victim_vec_t'(1) << evict_index_d4 : '0;
  assign victim_free_d3 = ((vic_dir_waiting ? '0 : vic_dir_free) | victim_mine_d3) &
      ~victim_taken_d4 & {VICTIMS{work_d3 == WORK_LOOKUP}};

  lhn_dir_decide u_decide (
      .lookup         (lookup_d3),
      .row            (row_d3),
      .busy           (busy_in_d3),
      .quarantine     (ras_dir_quarantine),
      .carry          (carry_d3),
      .in_victim      (in_victim_d3),
      .in_victim_index(in_victim_index_d3),
      .victim_free    (victim_free_d3),
      .bcast_all      (global_bcast),
      .result         (result_d3),
      .job_valid      (job_valid_d3),
      .job            (job_d3),
      .row_new        (row_new_d3),
      .touched        (touched_d3),
      .evict          (evict_d3),
      .evict_index    (evict_index_d3),
      .evict_entry    (evict_entry_d3),
      .carry_new      (carry_new_d3)
  );

  // Rewrite of a cleared broadcast set: its disabled ways become invalid with
  // good check bits
  dir_row_t row_clear_d3;

  always_comb begin
    row_clear_d3 = row_d3;
    for (int way = 0; way < WAYS; way++) begin
      if (row_d3.bad[way] || rewrite_mask[way]) begin
        row_clear_d3.ways[way] = '0;
        row_clear_d3.bad[way]  = 1'b0;
      end
    end
  end

  // Ways disabled by this read and not yet in the table
  way_vec_t recorded_d3;
  way_vec_t disabled_d3;

  assign disabled_d3 = ram_bad_d3 & ~recorded_d3;

  // One event per lookup. When a lookup has two, the more severe is kept: an
  // uncorrectable error, then a lost line, then a correctable error.
  always_comb begin
    evt_valid_d3 = 1'b0;
    evt_d3       = '0;
    evt_d3.owner = lookup_d3.owner;
    evt_d3.set   = result_d3.set;
    evt_d3.line  = lookup_d3.line;
    evt_d3.agent = lookup_d3.src;
    if (report_d3.valid && report_d3.uncorrectable && (report_d3.plru || (|disabled_d3))) begin
      evt_valid_d3 = 1'b1;
      evt_d3.kind  = EVT_DIR_UNCORRECTABLE;
    end else if (result_d3.lost_line && (work_d3 == WORK_LOOKUP)) begin
      evt_valid_d3 = 1'b1;
      evt_d3.kind  = EVT_LOST_LINE;
      evt_d3.agent = result_d3.owner_agent;
      evt_d3.way   = result_d3.way;
    end else if (report_d3.valid && !report_d3.uncorrectable) begin
      evt_valid_d3 = 1'b1;
      evt_d3.kind  = EVT_DIR_CORRECTABLE;
    end
    if (evt_d3.kind != EVT_LOST_LINE) begin
      evt_d3.way      = report_d3.way;
      evt_d3.syndrome = report_d3.syndrome;
      evt_d3.detail   = {1'b0, report_d3.plru};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_d4      <= 1'b0;
      job_valid_d4  <= 1'b0;
      evt_valid_d4  <= 1'b0;
      evt_count_d4  <= '0;
      superseded_d4 <= 1'b0;
      evict_d4      <= 1'b0;
      bank_write_d4 <= '0;
    end else begin
      valid_d4      <= valid_d3;
      job_valid_d4  <= valid_d3 && (work_d3 == WORK_LOOKUP) && job_valid_d3;
      evt_valid_d4  <= valid_d3 && (work_d3 != WORK_CLEAR) && evt_valid_d3;
      evt_count_d4  <= '0;
      evt_count_d4[EVT_DIR_CORRECTABLE] <= valid_d3 && (work_d3 != WORK_CLEAR) &&
          report_d3.valid && !report_d3.uncorrectable;
      evt_count_d4[EVT_DIR_UNCORRECTABLE] <= valid_d3 && (work_d3 != WORK_CLEAR) &&
          evt_valid_d3 && (evt_d3.kind == EVT_DIR_UNCORRECTABLE);
      evict_d4      <= valid_d3 && (work_d3 == WORK_LOOKUP) && evict_d3;
      superseded_d4 <= valid_d3 && (superseded_d3 || (fire_d0 && ahead_d0[2]));
      bank_write_d4 <= bank_write_d3;
    end
  end

  // A row taken from a lookup ahead must be written, because that lookup left
  // its write to this one.
  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_bank_write
    assign bank_write_d3[bank] = valid_d3 && write_next_d3 &&
        !(superseded_d3 || (fire_d0 && ahead_d0[2])) &&
        (set_bank(line_set(lookup_d3.line)) == bank_t'(bank));
  end

  always_comb begin
    if (work_d3 == WORK_CLEAR) begin
      row_next_d3     = row_clear_d3;
      touched_next_d3 = '0;
      carry_next_d3   = carry_age(carry_d3);
      write_next_d3   = 1'b1;
    end else if (work_d3 == WORK_SCRUB) begin
      row_next_d3     = row_d3;
      touched_next_d3 = '0;
      carry_next_d3   = carry_age(carry_d3);
      write_next_d3   = (source_d3 != ROW_FROM_RAM) || fixed_d3;
    end else begin
      row_next_d3     = row_new_d3;
      touched_next_d3 = touched_d3;
      carry_next_d3   = carry_age(carry_new_d3);
      write_next_d3   = (source_d3 != ROW_FROM_RAM) || fixed_d3 || (|touched_d3);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_d3) begin
      work_d4        <= work_d3;
      result_d4      <= result_d3;
      job_d4         <= job_d3;
      evt_d4         <= evt_d3;
      evict_index_d4 <= evict_index_d3;
      evict_entry_d4 <= evict_entry_d3;
      disabled_d4    <= (work_d3 != WORK_CLEAR) ? disabled_d3 : '0;
      touched_d4     <= touched_next_d3;
      carry_d4       <= carry_next_d3;
      write_d4       <= write_next_d3;
    end
  end

  // The D4 row is cleared by reset and holds still during the init walk, which has
  // every bank, so the walk writes the code of an empty row with no mask in front
  // of the encoders.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_d4 <= '0;
    end else if (valid_d3) begin
      row_d4 <= row_next_d3;
    end
  end

  assign dir_trk_result_valid = valid_d4 && (work_d4 == WORK_LOOKUP);
  assign dir_trk_result       = result_d4;
  assign dir_snp_job_valid    = job_valid_d4;
  assign dir_snp_job          = job_d4;

  // D4 victim move
  // The victim's presence is decoded here, off the D3 path, with quarantined
  // agents stripped. An owner in quarantine leaves a lost line with no snoop.
  agent_vec_t victim_agents;
  agent_t     victim_first;
  // verilator lint_off UNUSEDSIGNAL
  // only the decode is used
  logic       victim_coarse;
  presence_t  victim_field_new;
  logic       victim_empty_new;
  // verilator lint_on UNUSEDSIGNAL

  lhn_dir_presence u_victim_presence (
      .field      (evict_entry_d4.presence),
      .removed    (ras_dir_quarantine),
      .op         (PRES_KEEP),
      .agent      ('0),
      .agents     (victim_agents),
      .first_agent(victim_first),
      .coarse     (victim_coarse),
      .field_new  (victim_field_new),
      .empty_new  (victim_empty_new)
  );

  assign dir_vic_alloc_valid = evict_d4;
  assign dir_vic_alloc = '{
          index: evict_index_d4,
          line: tag_line(evict_entry_d4.tag, result_d4.set),
          state: evict_entry_d4.state,
          targets: victim_agents,
          lost: (evict_entry_d4.state == DIR_O) &&
              |(ras_dir_quarantine & (agent_vec_t'(1) << victim_first))
      };
  assign dir_vic_alloc_agent = victim_first;

  // Broadcast-set table
  logic table_overflow;

  lhn_dir_bcast u_bcast (
      .clk          (clk),
      .rst_n        (rst_n),
      .update_valid (valid_d4 && (disabled_d4 != '0)),
      .update_set   (result_d4.set),
      .update_mask  (disabled_d4),
      .check_set    (line_set(lookup_d3.line)),
      .check_mask   (recorded_d3),
      .clear_valid  (ras_dir_bcast_clear_valid),
      .clear_index  (ras_dir_bcast_clear_index),
      .global_clear (ras_dir_global_clear),
      .rewrite_valid(rewrite_valid),
      .rewrite_set  (rewrite_set),
      .rewrite_taken(rewrite_fire_d0),
      .rewrite_mask (rewrite_mask),
      .rewrite_done (valid_d4 && (work_d4 == WORK_CLEAR)),
      .table_entries(dir_ras_bcast),
      .global_mode  (global_bcast),
      .overflow     (table_overflow)
  );

  assign dir_ras_global_bcast = global_bcast;

  // Events
  // The overflow of the table comes from the same lookup as its uncorrectable
  // error, so it waits for the next cycle without a lookup event.
  logic overflow_pending_q;
  set_t overflow_set_q;
  logic overflow_send;

  assign overflow_send = overflow_pending_q && !evt_valid_d4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overflow_pending_q <= 1'b0;
    end else if (table_overflow || overflow_send) begin
      overflow_pending_q <= table_overflow;
    end
  end

  always_ff @(posedge clk) begin
    if (table_overflow) begin
      overflow_set_q <= result_d4.set;
    end
  end

  always_comb begin
    dir_ras_evt_count = evt_count_d4;
    dir_ras_evt_count[EVT_BCAST_OVERFLOW] = table_overflow;
  end

  always_comb begin
    dir_ras_evt_valid = evt_valid_d4 || overflow_send;
    dir_ras_evt       = evt_d4;
    if (!evt_valid_d4) begin
      dir_ras_evt      = '0;
      dir_ras_evt.kind = EVT_BCAST_OVERFLOW;
      dir_ras_evt.set  = overflow_set_q;
    end
  end

  // Init walk
  assign init_active          = !dir_init_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_row_q <= '0;
    end else if (init_active) begin
      init_row_q <= init_row_q + row_addr_t'(1);
    end
  end

  assign init_last = init_active && (init_row_q == LAST_ROW);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dir_init_done <= 1'b0;
    end else if (init_last) begin
      dir_init_done <= 1'b1;
    end
  end

  // Each bank has its own copy of the flag for its RAM enables and its bank_free,
  // to keep its fan-out off the D0 read path.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_bank_q <= '1;
    end else if (init_last) begin
      init_bank_q <= '0;
    end
  end

endmodule
