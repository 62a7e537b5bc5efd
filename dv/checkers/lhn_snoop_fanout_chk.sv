// Snoop fan-out rules: one live entry per owner, nothing sent from a dropped entry,
// and the flags that the work register keeps beside its targets.

// The work register's struct comes in by field
// verilator lint_off UNUSEDSIGNAL
module lhn_snoop_fanout_chk
  import lhn_cfg_pkg::*;
  import lhn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [OWNERS-1:0] job_write,
    input logic [OWNERS-1:0] settled,
    input logic [OWNERS-1:0] want_q,
    input logic [OWNERS-1:0] want_set,

    input logic              queue_head_valid_q,
    input logic [OWNERS-1:0] queue_head_onehot_q,

    input logic                    work_valid_q,
    input logic                    work_last_q,
    input logic                    work_found_q,
    input agent_vec_t              work_remaining,
    input owner_t                  work_owner,
    input logic       [OWNERS-1:0] work_onehot_q,
    input logic       [OWNERS-1:0] send_hit
);

  // Assertions are disabled by the asynchronous reset on purpose
  // verilator lint_off SYNCASYNCNET

  logic [OWNERS-1:0] head_entry;
  logic [OWNERS-1:0] work_entry;
  logic [OWNERS-1:0] live_entry;

  assign head_entry = queue_head_valid_q ? queue_head_onehot_q : '0;
  assign work_entry = work_found_q ? work_onehot_q : '0;
  assign live_entry = want_q | head_entry | work_entry;

  // Entries
  set_only_when_free :
  assert property (@(posedge clk) disable iff (!rst_n) (want_set & live_entry) == '0)
  else $error("snoop: second entry for owners %h, live %h", want_set & live_entry, live_entry);

  set_only_when_open :
  assert property (@(posedge clk) disable iff (!rst_n) (want_set & settled) == '0)
  else $error("snoop: entry for settled owners %h", want_set & settled);

  head_when_flagged :
  assert property (@(posedge clk) disable iff (!rst_n) want_q != '0 |-> queue_head_valid_q)
  else $error("snoop: owners %h flagged with no head", want_q);

  head_not_flagged :
  assert property (@(posedge clk) disable iff (!rst_n) (want_q & head_entry) == '0)
  else $error("snoop: head owner %h is still flagged", head_entry);

  queue_head_onehot :
  assert property (@(posedge clk) disable iff (!rst_n)
    queue_head_valid_q |-> $onehot(queue_head_onehot_q))
  else $error("snoop: queue head one-hot %h", queue_head_onehot_q);

  // Dropped entries send nothing until the owner's next job
  for (genvar index = 0; index < OWNERS; index++) begin : gen_owner
    logic voided_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        voided_q <= 1'b0;
      end else if (job_write[index]) begin
        voided_q <= 1'b0;
      end else if (settled[index] && live_entry[index]) begin
        voided_q <= 1'b1;
      end
    end

    no_send_when_voided :
    assert property (@(posedge clk) disable iff (!rst_n) send_hit[index] |-> !voided_q)
    else $error("snoop: owner %0d sent from a dropped entry", index);
  end

  // Work register flags
  // An entry popped with no silent agent left holds no target and frees at once.
  work_last_flag :
  assert property (@(posedge clk) disable iff (!rst_n) work_valid_q |-> work_last_q == ($countones(
      work_remaining
  ) <= 1))
  else $error("snoop: last-target flag %0d with targets %h", work_last_q, work_remaining);

  work_found_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
    work_found_q == (work_valid_q && work_remaining != '0))
  else $error("snoop: target-left flag %0d with targets %h", work_found_q, work_remaining);

  work_owner_onehot :
  assert property (@(posedge clk) disable iff (!rst_n)
    work_valid_q |-> work_onehot_q == (OWNERS)'(1) << work_owner)
  else $error("snoop: work owner %0d with one-hot %h", work_owner, work_onehot_q);

  // verilator lint_on SYNCASYNCNET

endmodule
// verilator lint_on UNUSEDSIGNAL
