// Register events caused by answers and data beats as they cross the input ports
#pragma once

#include "agent.h"

namespace lhn {

class Env;

// One cycle's snoop response and data-in beat, either may be null. Events are logged in
// the home's order: data-in parity, snoop-response parity, then the other data-in and
// snoop-response events.
void account_answers(Env& env, const Agent* srsp_agent, const OutSrsp* srsp,
                     const Agent* din_agent, const OutDin* din);

}  // namespace lhn
