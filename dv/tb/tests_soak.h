#pragma once

#include "bench.h"

namespace tb {

void target_busy_seed20(Bench& bench);

}  // namespace tb
