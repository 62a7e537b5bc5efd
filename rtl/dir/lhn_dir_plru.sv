// Tree pseudo-LRU over the ways of one set. Node n has children 2n+1 (lower half of
// its ways) and 2n+2 (upper half), and a set bit sends the next choice to the upper
// half. A touch points every node on the way's path away from it. The choice
// follows the bits among the candidate ways, crossing to the other half of a node
// only when the half it points at holds no candidate.

module lhn_dir_plru
  import lhn_pkg::*;
  import lhn_dir_pkg::*;
(
    input  plru_t    state,
    input  way_vec_t candidates,
    output logic     found,
    output way_t     choice,
    input  logic     touch,
    input  way_t     touch_way,
    output plru_t    state_new
);

  localparam int LEVELS = WAY_W;

  function automatic way_vec_t half_mask(int level, int index, bit upper);
    way_vec_t mask;
    int span;
    int first;
    span  = WAYS >> (level + 1);
    first = (2 * index + (upper ? 1 : 0)) * span;
    mask  = '0;
    for (int way = first; way < first + span; way++) begin
      mask[way] = 1'b1;
    end
    return mask;
  endfunction

  logic [PLRU_W-1:0] go_upper;

  // Per node: which half the next choice goes to
  for (genvar level = 0; level < LEVELS; level++) begin : gen_level
    for (genvar index = 0; index < (1 << level); index++) begin : gen_node
      localparam int NODE = (1 << level) - 1 + index;
      localparam way_vec_t LOWER = half_mask(level, index, 1'b0);
      localparam way_vec_t UPPER = half_mask(level, index, 1'b1);

      assign go_upper[NODE] = state[NODE] ? |(candidates & UPPER) : !(|(candidates & LOWER));

      // Touch
      logic on_path;

      if (level == 0) begin : gen_root
        assign on_path = 1'b1;
      end else begin : gen_inner
        assign on_path = touch_way[LEVELS-1-:level] == level'(index);
      end

      assign state_new[NODE] = (touch && on_path) ? !touch_way[LEVELS-1-level] : state[NODE];
    end
  end

  // Choice, one level at a time
  always_comb begin
    int node;
    node   = 0;
    choice = '0;
    for (int level = 0; level < LEVELS; level++) begin
      choice[LEVELS-1-level] = go_upper[node];
      node = 2 * node + 1 + int'(go_upper[node]);
    end
  end

  assign found = |candidates;

endmodule
