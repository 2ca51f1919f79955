// Top-level tests of the service levels: token buckets, minimum grant and excess pool
#pragma once

#include "env.h"

namespace tb {

void low_rate_tokens(Env& env);
void token_conformance(Env& env);
void excess_redistribution(Env& env);

// How many grants the token model checked, and how many of them exactly
void token_figures(Env& env);

// Rate register value for a rate in Mb/s, to the nearest unit of 2^-16 bytes per TQ
uint32_t rate_of(double mbps);
double mbps_of(uint32_t rate);

}  // namespace tb
