// Head flags of the sync unit's waiter table. From the waiters that stay after this
// cycle's removals, we find for every entry whether it is first or second in its
// word's park order. Both come from flops only, so the execute stage picks the next
// head of the executing word from them with a late select.

module lhn_sync_order
  import lhn_sync_pkg::*;
#(
    parameter int WAITERS = SYNC_WAITERS
) (
    input logic [WAITERS-1:0] staying,
    input logic [WAITERS-1:0] entry_ahead[WAITERS],

    output logic [WAITERS-1:0] first,
    output logic [WAITERS-1:0] second
);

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

endmodule
