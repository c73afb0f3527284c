#pragma once

#include "bench.h"

namespace tb {

void retired_window_lost_hits(Bench& bench);
void retired_window_random(Bench& bench);
void latency_decrease_pending(Bench& bench);
void window_before_reset(Bench& bench);

}  // namespace tb
