#include "ras_account.h"

#include "env.h"

namespace lhn {

void account_srsp(Env& env, const Agent& agent, const OutSrsp& out) {
    RasRegs& regs = env.regs;
    const Srsp& srsp = out.msg.srsp;
    const int message = srsp.op == SRSP_COMP_ACK ? MSG_COMPACK : MSG_SNOOP_RESPONSE;
    auto log = [&](int cause) {
        regs.log(REG_ANSWER_ERR_LOG, RasRegs::answer_log(cause, message, srsp.op, srsp.src,
                                                         srsp.owner, srsp.attempt));
    };

    if (srsp_parity(srsp) != out.msg.parity) {
        regs.count(CNT_SRSP_PARITY);
        regs.raise(IRQ_ANSWER_PARITY);
        log(ANSWER_SRSP_PARITY);
    } else if (agent.quarantined) {
        regs.count(CNT_QUARANTINE_DROP);
        regs.raise(IRQ_QUARANTINED_TRAFFIC);
        log(ANSWER_FROM_QUARANTINED);
    } else if (!out.expected) {
        regs.count(message == MSG_COMPACK ? CNT_UNEXPECTED_WRITE : CNT_UNEXPECTED_ANSWER);
        regs.raise(IRQ_UNEXPECTED);
        log(ANSWER_UNEXPECTED);
    }
}

void account_din_beat(Env& env, const Agent& agent, const OutDin& out, int beat) {
    RasRegs& regs = env.regs;
    const DinMsg& msg = out.beats[beat];
    const Din& din = msg.din;
    const int message = din.kind == DIN_WRITE ? MSG_WRITE_DATA : MSG_SNOOP_DATA;
    auto log = [&](int cause) {
        regs.log(REG_ANSWER_ERR_LOG, RasRegs::answer_log(cause, message, din.kind, din.src,
                                                         din.owner, din.attempt));
    };

    if (din_header_parity(din) != msg.header_parity) {
        regs.count(CNT_DIN_HEADER_PARITY);
        regs.raise(IRQ_ANSWER_PARITY);
        log(ANSWER_DIN_HEADER);
        return;
    }
    if (agent.quarantined) {
        regs.count(CNT_QUARANTINE_DROP);
        regs.raise(IRQ_QUARANTINED_TRAFFIC);
        log(ANSWER_FROM_QUARANTINED);
        return;
    }
    if (din_payload_parity(din) != msg.payload_parity) {
        regs.count(CNT_DIN_PAYLOAD_PARITY);
        regs.raise(IRQ_ANSWER_PARITY);
        log(ANSWER_DIN_PAYLOAD);
    }
    if (!out.expected) {
        regs.count(message == MSG_WRITE_DATA ? CNT_UNEXPECTED_WRITE : CNT_UNEXPECTED_ANSWER);
        regs.raise(IRQ_UNEXPECTED);
        log(ANSWER_UNEXPECTED);
    }
}

}  // namespace lhn
