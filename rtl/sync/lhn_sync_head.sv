// Head flags of the sync unit's waiter table, one per word. From the waiters that
// stay after this cycle's removals, we find for every entry whether it is first or
// second in its word's park order, from flops only. The execute stage's late outcome
// then only sets a few control flops, and the next cycle's head flags are resolved
// from the registered flags early in that cycle: away from the executed word the
// head is the first waiter, on it a handover to a head that stays leaves the second,
// a wake or a poison of the word leaves none, and a park heads a word left empty.

module lhn_sync_head
  import lhn_sync_pkg::*;
#(
    parameter  int WAITERS = SYNC_WAITERS,
    localparam int ENTRY_W = $clog2(WAITERS)
) (
    input logic clk,
    input logic rst_n,

    input logic [WAITERS-1:0] staying,
    input logic [WAITERS-1:0] entry_ahead[WAITERS],

    // the executed word and what its outcome leaves on it
    input logic [WAITERS-1:0] exec_match,
    input logic               promote,
    input logic               clear_word,
    input logic               park_valid,
    input logic [ENTRY_W-1:0] park_entry,
    input logic               park_head,

    output logic [WAITERS-1:0] head
);

  if (WAITERS != 2 ** ENTRY_W) begin : gen_size_check
    $error("lhn_sync_head: WAITERS must be a power of two");
  end

  // First and second of every word
  logic [WAITERS-1:0] first;
  logic [WAITERS-1:0] second;

  for (genvar entry = 0; entry < WAITERS; entry++) begin : gen_entry
    logic [WAITERS-1:0] ahead;
    logic               any_ahead;
    logic               many_ahead;

    assign ahead = entry_ahead[entry] & staying;

    // One or more, and two or more, of the waiters ahead, as a balanced tree
    always_comb begin
      logic [WAITERS-1:0] any_node;
      logic [WAITERS-1:0] many_node;
      any_node  = ahead;
      many_node = '0;
      for (int width = WAITERS; width > 1; width = width / 2) begin
        for (int node = 0; node < width / 2; node++) begin
          many_node[node] = many_node[2*node] || many_node[2*node+1] ||
              (any_node[2*node] && any_node[2*node+1]);
          any_node[node] = any_node[2*node] || any_node[2*node+1];
        end
      end
      any_ahead  = any_node[0];
      many_ahead = many_node[0];
    end

    assign first[entry]  = staying[entry] && !any_ahead;
    assign second[entry] = staying[entry] && any_ahead && !many_ahead;
  end

  // Registered flags and the executed word's outcome
  logic [WAITERS-1:0] first_q;
  logic [WAITERS-1:0] second_q;
  logic [WAITERS-1:0] match_q;
  logic               promote_q;
  logic               clear_word_q;
  logic               park_valid_q;
  logic [ENTRY_W-1:0] park_entry_q;
  logic               park_head_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_q      <= '0;
      second_q     <= '0;
      promote_q    <= 1'b0;
      clear_word_q <= 1'b0;
      park_valid_q <= 1'b0;
    end else begin
      first_q      <= first;
      second_q     <= second;
      promote_q    <= promote;
      clear_word_q <= clear_word;
      park_valid_q <= park_valid;
    end
  end

  always_ff @(posedge clk) begin
    match_q      <= exec_match;
    park_entry_q <= park_entry;
    park_head_q  <= park_head;
  end

  always_comb begin
    for (int entry = 0; entry < WAITERS; entry++) begin
      if (park_valid_q && park_entry_q == ENTRY_W'(entry)) begin
        head[entry] = park_head_q;
      end else if (match_q[entry] && clear_word_q) begin
        head[entry] = 1'b0;
      end else if (match_q[entry] && promote_q) begin
        head[entry] = second_q[entry];
      end else begin
        head[entry] = first_q[entry];
      end
    end
  end

endmodule
