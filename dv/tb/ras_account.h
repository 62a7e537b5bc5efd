// Register events caused by answers and data beats as they cross the input ports
#pragma once

#include "agent.h"

namespace lhn {

class Env;

void account_srsp(Env& env, const Agent& agent, const OutSrsp& out);
void account_din_beat(Env& env, const Agent& agent, const OutDin& out, int beat);

}  // namespace lhn
