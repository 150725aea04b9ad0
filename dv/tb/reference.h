#pragma once

#include "memory.h"
#include "scoreboard.h"

namespace tb {

// float64 attention over the decoded pages, against the outputs and log-sum-exp
// in memory; the tolerance is loose on purpose, since bit-exact results are the
// model's business and this check is after wrong tokens, masks, scales and rows
void check_attention(const Memory &mem, const Job &job);

// appended tokens and opened page scales against the source values
void check_append(const Memory &mem, const Job &job);

}  // namespace tb
