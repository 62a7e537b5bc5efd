// Per-tracker control fields of the line cache's operations
package lhn_alc_issue_pkg;

  import lhn_pkg::*;

  typedef struct packed {
    agent_t                 src;
    txn_t                   txn;
    logic                   posted;
    logic                   sync;
    logic                   reduce;
    amo_op_e                op;
    logic                   size64;
    logic [LINE_WORD_W-1:0] word;
    logic                   upper;
  } amo_ctl_t;

endpackage
