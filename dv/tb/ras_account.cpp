#include "ras_account.h"

#include "env.h"

namespace lhn {

namespace {

void log_answer(RasRegs& regs, int cause, int message, int op, int agent, int owner,
                int attempt) {
    regs.log(REG_ANSWER_ERR_LOG, RasRegs::answer_log(cause, message, op, agent, owner, attempt));
}

bool srsp_parity_error(RasRegs& regs, const OutSrsp& out) {
    const Srsp& srsp = out.msg.srsp;
    if (srsp_parity(srsp) == out.msg.parity) return false;
    regs.count(CNT_SRSP_PARITY);
    regs.raise(IRQ_ANSWER_PARITY);
    log_answer(regs, ANSWER_SRSP_PARITY, srsp.op == SRSP_COMP_ACK ? MSG_COMPACK : MSG_SNOOP_RESPONSE,
               srsp.op, srsp.src, srsp.owner, srsp.attempt);
    return true;
}

void srsp_other(RasRegs& regs, const Agent& agent, const OutSrsp& out) {
    const Srsp& srsp = out.msg.srsp;
    const int message = srsp.op == SRSP_COMP_ACK ? MSG_COMPACK : MSG_SNOOP_RESPONSE;
    if (agent.quarantined) {
        regs.count(CNT_QUARANTINE_DROP);
        regs.raise(IRQ_QUARANTINED_TRAFFIC);
        log_answer(regs, ANSWER_FROM_QUARANTINED, message, srsp.op, srsp.src, srsp.owner,
                   srsp.attempt);
    } else if (!out.expected) {
        regs.count(message == MSG_COMPACK ? CNT_UNEXPECTED_WRITE : CNT_UNEXPECTED_ANSWER);
        regs.raise(IRQ_UNEXPECTED);
        log_answer(regs, ANSWER_UNEXPECTED, message, srsp.op, srsp.src, srsp.owner,
                   srsp.attempt);
    }
}

bool din_header_error(RasRegs& regs, const OutDin& out) {
    const DinMsg& msg = out.beats[out.next_beat];
    const Din& din = msg.din;
    if (din_header_parity(din) == msg.header_parity) return false;
    regs.count(CNT_DIN_HEADER_PARITY);
    regs.raise(IRQ_ANSWER_PARITY);
    log_answer(regs, ANSWER_DIN_HEADER, din.kind == DIN_WRITE ? MSG_WRITE_DATA : MSG_SNOOP_DATA,
               din.kind, din.src, din.owner, din.attempt);
    return true;
}

void din_other(RasRegs& regs, const Agent& agent, const OutDin& out) {
    const DinMsg& msg = out.beats[out.next_beat];
    const Din& din = msg.din;
    const int message = din.kind == DIN_WRITE ? MSG_WRITE_DATA : MSG_SNOOP_DATA;
    if (agent.quarantined) {
        regs.count(CNT_QUARANTINE_DROP);
        regs.raise(IRQ_QUARANTINED_TRAFFIC);
        log_answer(regs, ANSWER_FROM_QUARANTINED, message, din.kind, din.src, din.owner,
                   din.attempt);
        return;
    }
    if (din_payload_parity(din) != msg.payload_parity) {
        regs.count(CNT_DIN_PAYLOAD_PARITY);
        regs.raise(IRQ_ANSWER_PARITY);
        log_answer(regs, ANSWER_DIN_PAYLOAD, message, din.kind, din.src, din.owner, din.attempt);
    }
    if (!out.expected) {
        regs.count(message == MSG_WRITE_DATA ? CNT_UNEXPECTED_WRITE : CNT_UNEXPECTED_ANSWER);
        regs.raise(IRQ_UNEXPECTED);
        log_answer(regs, ANSWER_UNEXPECTED, message, din.kind, din.src, din.owner, din.attempt);
    }
}

}  // namespace

void account_answers(Env& env, const Agent* srsp_agent, const OutSrsp* srsp,
                     const Agent* din_agent, const OutDin* din) {
    RasRegs& regs = env.regs;
    const bool din_bad = din && din_header_error(regs, *din);
    const bool srsp_bad = srsp && srsp_parity_error(regs, *srsp);
    if (din && !din_bad) din_other(regs, *din_agent, *din);
    if (srsp && !srsp_bad) srsp_other(regs, *srsp_agent, *srsp);
}

}  // namespace lhn
