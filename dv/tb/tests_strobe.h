#pragma once

#include "bench.h"

namespace tb {

void strobe_extra(Bench& bench);
void strobe_late(Bench& bench);
void strobe_errors_random(Bench& bench);
void reset_pulse_320(Bench& bench);
void reset_pulse_1280(Bench& bench);

}  // namespace tb
