// RAS event sources, counters, logs and register offsets
package lhn_ras_pkg;

  import lhn_cfg_pkg::*;
  import lhn_pkg::*;

  // event sources, in log priority order
  localparam int RAS_SRC_INGRESS = 0;
  localparam int RAS_SRC_TRACKER = 1;
  localparam int RAS_SRC_DIR = 2;
  localparam int RAS_SRC_SNOOP = 3;
  localparam int RAS_SRC_LINEBUF = 4;
  localparam int RAS_SRC_AXI = 5;
  localparam int RAS_SRC_ALC = 6;
  localparam int RAS_SRC_VICTIM = 7;
  localparam int RAS_SOURCES = 8;

  typedef struct packed {
    logic       valid;
    evt_t       evt;
    evt_count_t count;
  } ras_src_t;

  // Answer events put the attempt in syndrome bits 1:0 and set syndrome bit 2 for
  // data-in. Request events put the transaction ID in the syndrome.
  localparam int EVT_ATTEMPT_LSB = 0;
  localparam int EVT_DIN_BIT = 2;

  // event counters
  localparam int COUNTERS = 28;
  localparam int COUNTER_INDEX_W = 5;
  localparam int COUNT_W = 32;
  localparam int INCREMENT_W = 7;

  // A quarantine can release the CompAck wait of every tracker and line block at once,
  // so the tracker reports a count rather than a strobe.
  localparam int RELEASE_COUNT_W = $clog2(TRACKERS + LINE_BLOCKS + 1);

  typedef logic [RELEASE_COUNT_W-1:0] release_count_t;

  typedef enum logic [COUNTER_INDEX_W-1:0] {
    CNT_DIR_CE             = 5'd0,
    CNT_DIR_UE             = 5'd1,
    CNT_LB_CE              = 5'd2,
    CNT_LB_UE              = 5'd3,
    CNT_ALC_CE             = 5'd4,
    CNT_ALC_UE             = 5'd5,
    CNT_REQ_HEADER_PARITY  = 5'd6,
    CNT_REQ_PAYLOAD_PARITY = 5'd7,
    CNT_SRSP_PARITY        = 5'd8,
    CNT_DIN_HEADER_PARITY  = 5'd9,
    CNT_DIN_PAYLOAD_PARITY = 5'd10,
    CNT_UNEXPECTED_ANSWER  = 5'd11,
    CNT_DUPLICATE_ANSWER   = 5'd12,
    CNT_UNEXPECTED_WRITE   = 5'd13,
    CNT_CREDIT_MISUSE      = 5'd14,
    CNT_RETRY              = 5'd15,
    CNT_AXI_READ_ERROR     = 5'd16,
    CNT_AXI_WRITE_ERROR    = 5'd17,
    CNT_SNOOP_TIMEOUT      = 5'd18,
    CNT_RESEND             = 5'd19,
    CNT_QUARANTINE         = 5'd20,
    CNT_QUARANTINE_DROP    = 5'd21,
    CNT_REQ_QUARANTINED    = 5'd22,
    CNT_WATCHDOG           = 5'd23,
    CNT_CREDIT_RECLAIM     = 5'd24,
    CNT_LOST_LINE          = 5'd25,
    CNT_BCAST_OVERFLOW     = 5'd26,
    CNT_QUARANTINE_RELEASE = 5'd27
  } counter_e;

  // interrupt causes
  localparam int IRQ_BITS = 18;

  typedef enum logic [4:0] {
    IRQ_DIR_CE              = 5'd0,
    IRQ_DIR_UE              = 5'd1,
    IRQ_RAM_CE              = 5'd2,
    IRQ_LB_UE               = 5'd3,
    IRQ_AXI_READ            = 5'd4,
    IRQ_AXI_WRITE           = 5'd5,
    IRQ_REQ_PARITY          = 5'd6,
    IRQ_ANSWER_PARITY       = 5'd7,
    IRQ_UNEXPECTED          = 5'd8,
    IRQ_CREDIT_MISUSE       = 5'd9,
    IRQ_QUARANTINE          = 5'd10,
    IRQ_WATCHDOG            = 5'd11,
    IRQ_BCAST_OVERFLOW      = 5'd12,
    IRQ_LOST_LINE           = 5'd13,
    IRQ_ALC_UE              = 5'd14,
    IRQ_SNOOP_TIMEOUT       = 5'd15,
    IRQ_CREDIT_RECLAIM      = 5'd16,
    IRQ_QUARANTINED_TRAFFIC = 5'd17
  } irq_e;

  localparam logic [IRQ_BITS-1:0] IRQ_ENABLE_RESET = 18'h07C2A;

  // logs
  localparam int LOGS = 6;

  typedef enum logic [2:0] {
    LOG_DIR      = 3'd0,
    LOG_LB       = 3'd1,
    LOG_REQ      = 3'd2,
    LOG_ANSWER   = 3'd3,
    LOG_AXI      = 3'd4,
    LOG_RECOVERY = 3'd5,
    LOG_NONE     = 3'd7
  } log_e;

  // register offsets
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_GEOMETRY = 12'h004;
  localparam logic [11:0] REG_CTRL = 12'h010;
  localparam logic [11:0] REG_SNOOP_TIMEOUT = 12'h014;
  localparam logic [11:0] REG_SCRUB_INTERVAL = 12'h018;
  localparam logic [11:0] REG_WATCHDOG = 12'h01C;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h020;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h024;
  localparam logic [11:0] REG_LOG_BASE = 12'h060;
  localparam logic [11:0] REG_AXI_LINE_LO = 12'h074;
  localparam logic [11:0] REG_AXI_LINE_HI = 12'h078;
  localparam logic [11:0] REG_RECOVERY_LOG = 12'h07C;
  localparam logic [11:0] REG_QUARANTINE_BASE = 12'h080;
  localparam logic [11:0] REG_BCAST_BASE = 12'h0A0;
  localparam logic [11:0] REG_SCRUB_STATUS = 12'h0C0;
  localparam logic [11:0] REG_BCAST_MODE = 12'h0C4;
  localparam logic [11:0] REG_SYNC_CANCEL_LO = 12'h0D0;
  localparam logic [11:0] REG_SYNC_CANCEL_HI = 12'h0D4;
  localparam logic [11:0] REG_SYNC_CANCEL = 12'h0D8;
  localparam logic [11:0] REG_SYNC_OCCUPANCY = 12'h0DC;
  localparam logic [11:0] REG_SYNC_ERR_LOG = 12'h0E0;
  localparam logic [11:0] REG_SYNC_ERR_ADDR_LO = 12'h0E4;
  localparam logic [11:0] REG_SYNC_ERR_ADDR_HI = 12'h0E8;
  localparam logic [11:0] REG_REDUCE_ERR_LOG = 12'h0EC;
  localparam logic [11:0] REG_REDUCE_ERR_ADDR_LO = 12'h0F0;
  localparam logic [11:0] REG_REDUCE_ERR_ADDR_HI = 12'h0F4;
  localparam logic [11:0] REG_COUNTER_BASE = 12'h100;

  // sync counters follow the event counters, from k = 28
  localparam int SYNC_COUNTERS = 7;
  localparam int SYNC_COUNTER_FIRST = COUNTERS;

  // reduction counters follow the sync counters, from k = 35
  localparam int REDUCE_COUNTERS = 2;
  localparam int REDUCE_COUNTER_FIRST = SYNC_COUNTER_FIRST + SYNC_COUNTERS;
  localparam int REDUCE_CNT_DONE = 0;
  localparam int REDUCE_CNT_ERROR = 1;

  localparam int QUARANTINE_REGS = 4;
  localparam int BLOCK_REVISION = 1;
  localparam logic [15:0] SNOOP_TIMEOUT_RESET = 16'd1024;
  localparam logic [23:0] SCRUB_INTERVAL_RESET = 24'd4096;
  localparam logic [23:0] SCRUB_INTERVAL_MIN = 24'd16;
  localparam logic [23:0] WATCHDOG_RESET = 24'd65535;

  typedef logic [15:0] snoop_timeout_t;
  typedef logic [23:0] period_t;

  function automatic counter_e kind_counter(evt_kind_e kind);
    case (kind)
      EVT_REQ_HEADER_PARITY:  return CNT_REQ_HEADER_PARITY;
      EVT_REQ_PAYLOAD_PARITY: return CNT_REQ_PAYLOAD_PARITY;
      EVT_CREDIT_MISUSE:      return CNT_CREDIT_MISUSE;
      EVT_SRSP_PARITY:        return CNT_SRSP_PARITY;
      EVT_DIN_HEADER_PARITY:  return CNT_DIN_HEADER_PARITY;
      EVT_DIN_PAYLOAD_PARITY: return CNT_DIN_PAYLOAD_PARITY;
      EVT_SNOOP_UNEXPECTED:   return CNT_UNEXPECTED_ANSWER;
      EVT_DIN_UNEXPECTED:     return CNT_UNEXPECTED_WRITE;
      EVT_COMPACK_UNEXPECTED: return CNT_UNEXPECTED_WRITE;
      EVT_DIR_CORRECTABLE:    return CNT_DIR_CE;
      EVT_DIR_UNCORRECTABLE:  return CNT_DIR_UE;
      EVT_LB_CORRECTABLE:     return CNT_LB_CE;
      EVT_LB_UNCORRECTABLE:   return CNT_LB_UE;
      EVT_AXI_READ_ERROR:     return CNT_AXI_READ_ERROR;
      EVT_AXI_WRITE_ERROR:    return CNT_AXI_WRITE_ERROR;
      EVT_LOST_LINE:          return CNT_LOST_LINE;
      EVT_ALC_CORRECTABLE:    return CNT_ALC_CE;
      EVT_ALC_UNCORRECTABLE:  return CNT_ALC_UE;
      EVT_SNOOP_DUPLICATE:    return CNT_DUPLICATE_ANSWER;
      EVT_SNOOP_TIMEOUT:      return CNT_SNOOP_TIMEOUT;
      EVT_SNOOP_RESEND:       return CNT_RESEND;
      EVT_QUARANTINE:         return CNT_QUARANTINE;
      EVT_QUARANTINE_DROP:    return CNT_QUARANTINE_DROP;
      EVT_REQ_QUARANTINED:    return CNT_REQ_QUARANTINED;
      EVT_WATCHDOG:           return CNT_WATCHDOG;
      EVT_CREDIT_RECLAIM:     return CNT_CREDIT_RECLAIM;
      EVT_BCAST_OVERFLOW:     return CNT_BCAST_OVERFLOW;
      default:                return CNT_RETRY;
    endcase
  endfunction

  function automatic irq_e kind_irq(evt_kind_e kind);
    case (kind)
      EVT_REQ_HEADER_PARITY, EVT_REQ_PAYLOAD_PARITY: return IRQ_REQ_PARITY;
      EVT_CREDIT_MISUSE: return IRQ_CREDIT_MISUSE;
      EVT_SRSP_PARITY, EVT_DIN_HEADER_PARITY, EVT_DIN_PAYLOAD_PARITY: return IRQ_ANSWER_PARITY;
      EVT_SNOOP_UNEXPECTED, EVT_DIN_UNEXPECTED, EVT_COMPACK_UNEXPECTED, EVT_SNOOP_DUPLICATE:
      return IRQ_UNEXPECTED;
      EVT_DIR_CORRECTABLE: return IRQ_DIR_CE;
      EVT_DIR_UNCORRECTABLE: return IRQ_DIR_UE;
      EVT_LB_CORRECTABLE, EVT_ALC_CORRECTABLE: return IRQ_RAM_CE;
      EVT_LB_UNCORRECTABLE: return IRQ_LB_UE;
      EVT_ALC_UNCORRECTABLE: return IRQ_ALC_UE;
      EVT_AXI_READ_ERROR: return IRQ_AXI_READ;
      EVT_AXI_WRITE_ERROR: return IRQ_AXI_WRITE;
      EVT_LOST_LINE: return IRQ_LOST_LINE;
      EVT_SNOOP_TIMEOUT, EVT_SNOOP_RESEND: return IRQ_SNOOP_TIMEOUT;
      EVT_QUARANTINE: return IRQ_QUARANTINE;
      EVT_QUARANTINE_DROP, EVT_REQ_QUARANTINED: return IRQ_QUARANTINED_TRAFFIC;
      EVT_WATCHDOG: return IRQ_WATCHDOG;
      EVT_CREDIT_RECLAIM: return IRQ_CREDIT_RECLAIM;
      default: return IRQ_BCAST_OVERFLOW;
    endcase
  endfunction

  // A retry raises no interrupt.
  function automatic logic kind_has_irq(evt_kind_e kind);
    return kind != EVT_RETRY;
  endfunction

  function automatic log_e kind_log(evt_kind_e kind);
    case (kind)
      EVT_DIR_CORRECTABLE, EVT_DIR_UNCORRECTABLE: return LOG_DIR;
      EVT_LB_CORRECTABLE, EVT_LB_UNCORRECTABLE, EVT_ALC_CORRECTABLE, EVT_ALC_UNCORRECTABLE:
      return LOG_LB;
      EVT_REQ_HEADER_PARITY, EVT_REQ_PAYLOAD_PARITY, EVT_CREDIT_MISUSE, EVT_REQ_QUARANTINED,
          EVT_QUARANTINE:
      return LOG_REQ;
      EVT_SRSP_PARITY, EVT_DIN_HEADER_PARITY, EVT_DIN_PAYLOAD_PARITY, EVT_SNOOP_UNEXPECTED,
          EVT_DIN_UNEXPECTED, EVT_COMPACK_UNEXPECTED, EVT_SNOOP_DUPLICATE, EVT_QUARANTINE_DROP:
      return LOG_ANSWER;
      EVT_AXI_READ_ERROR, EVT_AXI_WRITE_ERROR: return LOG_AXI;
      EVT_WATCHDOG, EVT_CREDIT_RECLAIM, EVT_LOST_LINE: return LOG_RECOVERY;
      default: return LOG_NONE;
    endcase
  endfunction

  // kinds that feed counter k, log g and interrupt bit b, as strobe masks
  function automatic evt_count_t counter_mask(int counter);
    evt_count_t mask;
    for (int kind = 0; kind < EVT_KINDS; kind++) begin
      mask[kind] = int'(kind_counter(evt_kind_e'(kind))) == counter;
    end
    return mask;
  endfunction

  function automatic evt_count_t log_mask(int log);
    evt_count_t mask;
    for (int kind = 0; kind < EVT_KINDS; kind++) begin
      mask[kind] = int'(kind_log(evt_kind_e'(kind))) == log;
    end
    return mask;
  endfunction

  function automatic evt_count_t irq_mask(int irq);
    evt_count_t mask;
    for (int kind = 0; kind < EVT_KINDS; kind++) begin
      mask[kind] = kind_has_irq(evt_kind_e'(kind)) && int'(kind_irq(evt_kind_e'(kind))) == irq;
    end
    return mask;
  endfunction

  // log words, valid in bit 0 and overflow in bit 31 are added by the log
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [30:1] log_fields(evt_t evt);
    logic [31:0] word;
    word = '0;
    case (kind_log(
        evt.kind
    ))
      LOG_DIR: begin
        word[1]     = evt.kind == EVT_DIR_UNCORRECTABLE;
        word[7:4]   = evt.way;
        word[15:8]  = evt.syndrome;
        word[26:16] = 11'(evt.set);
      end
      LOG_LB: begin
        word[1]     = evt.kind inside {EVT_LB_UNCORRECTABLE, EVT_ALC_UNCORRECTABLE};
        word[2]     = evt.kind inside {EVT_ALC_CORRECTABLE, EVT_ALC_UNCORRECTABLE};
        word[15:8]  = evt.syndrome;
        word[22:16] = 7'(evt.owner);
      end
      LOG_REQ: begin
        case (evt.kind)
          EVT_REQ_HEADER_PARITY:  word[3:1] = 3'd0;
          EVT_REQ_PAYLOAD_PARITY: word[3:1] = 3'd1;
          EVT_CREDIT_MISUSE:      word[3:1] = 3'd2;
          EVT_REQ_QUARANTINED:    word[3:1] = 3'd3;
          default:                word[3:1] = 3'd4;
        endcase
        word[14:8]  = 7'(evt.agent);
        word[23:16] = evt.kind == EVT_QUARANTINE ? 8'(evt.owner) : evt.syndrome;
      end
      LOG_ANSWER: begin
        case (evt.kind)
          EVT_SNOOP_DUPLICATE:    word[3:1] = 3'd1;
          EVT_SRSP_PARITY:        word[3:1] = 3'd2;
          EVT_DIN_HEADER_PARITY:  word[3:1] = 3'd3;
          EVT_DIN_PAYLOAD_PARITY: word[3:1] = 3'd4;
          EVT_QUARANTINE_DROP:    word[3:1] = 3'd5;
          default:                word[3:1] = 3'd0;
        endcase
        if (evt.syndrome[EVT_DIN_BIT]) begin
          word[5:4] = evt.detail == DIN_WRITE ? 2'd3 : 2'd2;
        end else begin
          word[5:4] = evt.detail == SRSP_COMP_ACK ? 2'd1 : 2'd0;
        end
        word[7:6]   = evt.detail;
        word[14:8]  = 7'(evt.agent);
        word[22:16] = 7'(evt.owner);
        word[25:24] = evt.syndrome[EVT_ATTEMPT_LSB+:ATTEMPT_W];
      end
      LOG_AXI: begin
        word[1]   = evt.kind == EVT_AXI_WRITE_ERROR;
        word[3:2] = evt.detail;
      end
      LOG_RECOVERY: begin
        case (evt.kind)
          EVT_WATCHDOG:       word[2:1] = {1'b0, evt.detail[0]};
          EVT_CREDIT_RECLAIM: word[2:1] = 2'd2;
          default:            word[2:1] = 2'd3;
        endcase
        word[14:8]  = 7'(evt.agent);
        word[22:16] = evt.kind == EVT_CREDIT_RECLAIM ? 7'd0 : 7'(evt.owner);
        word[23]    = evt.kind == EVT_CREDIT_RECLAIM && evt.detail[0];
      end
      default: word = '0;
    endcase
    return word[30:1];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

endpackage
