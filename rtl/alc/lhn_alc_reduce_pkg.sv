// Types shared by the reduction engine's modules

package lhn_alc_reduce_pkg;
  import lhn_pkg::*;
  import lhn_cfg_pkg::*;

  // rows of the data store: the slots and the scratch row
  localparam int REDUCE_ROWS = ALC_LINES + 1;
  localparam int REDUCE_ROW_W = $clog2(REDUCE_ROWS);

  typedef logic [LANE_ELEMS-1:0] select_t;

  // A reduction as the engine keeps it, from the take to its Comp
  typedef struct packed {
    trk_t                    trk;
    logic [REDUCE_ROW_W-1:0] row;
    amo_op_e                 op;
    logic                    size64;
    agent_t                  src;
    txn_t                    txn;
    logic                    void_end;
  } red_ctl_t;

endpackage
