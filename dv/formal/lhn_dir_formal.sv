// Proof harness for exclusive ownership in the directory's decide stage.
// One directory set is held in a register and every lookup writes the decide
// stage's new row back into it, which is what the RAM, SECDED and the bypass give
// the next lookup of the set. A way that fails decode stays disabled until a clear
// rewrites it as invalid. Every other input of the stage is left free.

module lhn_dir_formal
  import lhn_cfg_pkg::*;
  import lhn_pkg::*;
  import lhn_dir_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        lookup_valid,
    input dir_lookup_t lookup,
    input way_vec_t    bad,
    input logic        clear,
    input way_vec_t    busy,
    input agent_vec_t  quarantine,
    input carry_list_t carry,
    input logic        in_victim,
    input victim_t     in_victim_index,
    input victim_vec_t victim_free,
    input logic        bcast_all
);

  // Reset in the first cycle only
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !init_q);
  end

  // Requesters are agents of the build
  always_comb begin
    assume (lookup.src < AGENT_W'(AGENTS));
  end

  // Stored set
  dir_entry_t [WAYS-1:0] ways_q;
  plru_t                 plru_q;
  way_vec_t              disabled_q;
  way_vec_t              disabled;
  dir_row_t              row;

  assign disabled = disabled_q | bad;
  assign row = '{bad: disabled, plru: plru_q, ways: ways_q};

  dir_result_t result;
  logic        job_valid;
  snp_job_t    job;
  dir_row_t    row_new;
  // verilator lint_off UNUSEDSIGNAL
  way_vec_t    touched;
  logic        evict;
  victim_t     evict_index;
  dir_entry_t  evict_entry;
  carry_list_t carry_new;
  // verilator lint_on UNUSEDSIGNAL

  lhn_dir_decide u_decide (
      .lookup         (lookup),
      .row            (row),
      .busy           (busy),
      .quarantine     (quarantine),
      .carry          (carry),
      .in_victim      (in_victim),
      .in_victim_index(in_victim_index),
      .victim_free    (victim_free),
      .bcast_all      (bcast_all),
      .result         (result),
      .job_valid      (job_valid),
      .job            (job),
      .row_new        (row_new),
      .touched        (touched),
      .evict          (evict),
      .evict_index    (evict_index),
      .evict_entry    (evict_entry),
      .carry_new      (carry_new)
  );

  // A clear takes the directory slot, so no lookup runs in its cycle
  always_comb begin
    assume (!(clear && lookup_valid));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ways_q     <= '0;
      plru_q     <= '0;
      disabled_q <= '0;
    end else if (clear) begin
      for (int way = 0; way < WAYS; way++) begin
        if (disabled[way]) begin
          ways_q[way] <= '0;
        end
      end
      disabled_q <= '0;
    end else begin
      if (lookup_valid) begin
        ways_q <= row_new.ways;
        plru_q <= row_new.plru;
      end
      disabled_q <= disabled;
    end
  end

  // One line of the set is watched. Its value is chosen freely and held, so the
  // properties hold for every line.
  tag_t watched_q;

  always_ff @(posedge clk) begin
    watched_q <= watched_q;
  end

  function automatic logic single_agent(presence_t presence);
    return presence != '0 && (presence & (presence - presence_t'(1))) == '0;
  endfunction

  // The watched line has at most one entry among the enabled ways, in a known
  // state, and an owned entry names one agent
  way_vec_t watched_ways;
  logic     entry_broken;

  always_comb begin
    entry_broken = 1'b0;
    for (int way = 0; way < WAYS; way++) begin
      watched_ways[way] = !disabled_q[way] && ways_q[way].state != DIR_I &&
          ways_q[way].tag == watched_q;
      if (watched_ways[way] && (ways_q[way].state > DIR_O ||
          (ways_q[way].state == DIR_O && !single_agent(ways_q[way].presence)))) begin
        entry_broken = 1'b1;
      end
    end
  end

  logic line_in_two_ways;

  assign line_in_two_ways = (watched_ways & (watched_ways - way_vec_t'(1))) != '0;

  // Copies recorded for the line before the lookup, quarantined agents dropped
  agent_vec_t recorded;
  agent_vec_t requester_onehot;
  agent_vec_t invalidated;
  dir_entry_t entry_after;
  logic       exclusive_grant;
  logic       grant_leaves_copy;

  always_comb begin
    recorded = '0;
    for (int way = 0; way < WAYS; way++) begin
      if (ways_q[way].state != DIR_I && !disabled[way] && ways_q[way].tag == line_tag(lookup.line)) begin
        recorded |= agent_vec_t'(ways_q[way].presence);
      end
    end
    recorded &= ~quarantine;
  end

  assign requester_onehot = agent_vec_t'(1) << lookup.src;
  assign invalidated = (job_valid && job.op != SNP_FWD_SHARED) ? job.targets : '0;
  assign entry_after = row_new.ways[result.way];
  assign exclusive_grant = lookup_valid && line_tag(lookup.line) == watched_q && !result.replay &&
      result.grant == GRANT_E;

  // An E grant leaves only when every other recorded copy is invalidated, recalled
  // or forwarded unique, and the entry made for it names the requester alone.
  assign grant_leaves_copy = exclusive_grant &&
      ((recorded & ~requester_onehot & ~invalidated) != '0 ||
       (result.way_valid && !(entry_after.state == DIR_O &&
                              agent_vec_t'(entry_after.presence) == requester_onehot)));

  always @(posedge clk) begin
    if (rst_n) begin
      owned_single_agent : assert (!entry_broken);
      one_entry_per_line : assert (!line_in_two_ways);
      exclusive_grant_alone : assert (!grant_leaves_copy);
    end
  end

endmodule
