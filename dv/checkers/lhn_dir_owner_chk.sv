// Exclusive ownership at the directory's decide stage

module lhn_dir_owner_chk
  import lhn_cfg_pkg::*;
  import lhn_pkg::*;
  import lhn_dir_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        lookup_valid,
    input dir_lookup_t lookup,
    input dir_row_t    row,
    input dir_row_t    row_new,
    input agent_vec_t  quarantine,
    input dir_result_t result,
    input logic        job_valid,
    input snp_job_t    job
);

  // verilator lint_off SYNCASYNCNET
  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // The pointer format of lhn128 has no one-bit-per-agent vector to check
  if (!PRESENCE_POINTERS) begin : gen_vector

    function automatic logic single_agent(presence_t presence);
      return presence != '0 && (presence & (presence - presence_t'(1))) == '0;
    endfunction

    function automatic logic owned_not_single(dir_row_t checked);
      logic found;
      found = 1'b0;
      for (int way = 0; way < WAYS; way++) begin
        if (!checked.bad[way] && checked.ways[way].state == DIR_O &&
            !single_agent(checked.ways[way].presence)) begin
          found = 1'b1;
        end
      end
      return found;
    endfunction

    // Copies recorded for the line, quarantined agents dropped
    agent_vec_t recorded;
    agent_vec_t requester_onehot;
    agent_vec_t invalidated;
    dir_entry_t entry_after;
    logic       grant_leaves_copy;

    always_comb begin
      recorded = '0;
      for (int way = 0; way < WAYS; way++) begin
        if (row.ways[way].state != DIR_I && !row.bad[way] &&
            row.ways[way].tag == line_tag(lookup.line)) begin
          recorded |= agent_vec_t'(row.ways[way].presence);
        end
      end
      recorded &= ~quarantine;
    end

    assign requester_onehot = agent_vec_t'(1) << lookup.src;
    assign invalidated = (job_valid && job.op != SNP_FWD_SHARED) ? job.targets : '0;
    assign entry_after = row_new.ways[result.way];
    assign grant_leaves_copy = !result.replay && result.grant == GRANT_E &&
        ((recorded & ~requester_onehot & ~invalidated) != '0 ||
         (result.way_valid && !(entry_after.state == DIR_O &&
                                agent_vec_t'(entry_after.presence) == requester_onehot)));

    owned_single_agent_read :
    assert property (lookup_valid |-> !owned_not_single(row))
    else $error("dir: an owned entry read for set %0d names more than one agent",
                line_set(lookup.line));

    owned_single_agent_written :
    assert property (lookup_valid |-> !owned_not_single(row_new))
    else $error("dir: an owned entry written for set %0d names more than one agent",
                line_set(lookup.line));

    exclusive_grant_alone :
    assert property (lookup_valid |-> !grant_leaves_copy)
    else $error("dir: E granted to agent %0d for line %0h while copies %0h stay recorded",
                lookup.src, lookup.line, recorded & ~requester_onehot & ~invalidated);

  end

endmodule
