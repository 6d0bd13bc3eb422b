// Clock steps early and late in a sent symbol, where the catch-up sees a different part of
// the drift than in the mid-symbol rate_step tests
#include "rate_step.h"
#include "registry.h"

namespace jdb {
namespace {

// Parts of the sent symbol, from the start of its prefix
constexpr StepPoint EARLY{0.05, 0.15};
constexpr StepPoint LATE{0.85, 0.95};

Register rate_step_4k_up_early("rate_step_4k_up_early", 1, 3000000, [](Env& env) { rate_step(env, 4096, -10.0, 10.0, EARLY); });
Register rate_step_4k_down_early("rate_step_4k_down_early", 1, 3000000,
                                 [](Env& env) { rate_step(env, 4096, 10.0, -10.0, EARLY); }, Set::Long);
Register rate_step_4k_up_late("rate_step_4k_up_late", 1, 3000000, [](Env& env) { rate_step(env, 4096, -10.0, 10.0, LATE); },
                              Set::Long);
Register rate_step_4k_down_late("rate_step_4k_down_late", 1, 3000000,
                                [](Env& env) { rate_step(env, 4096, 10.0, -10.0, LATE); }, Set::Long);
Register rate_step_8k_up_early("rate_step_8k_up_early", 1, 6000000,
                               [](Env& env) { rate_step(env, 8192, -10.0, 10.0, EARLY); }, Set::Long);
Register rate_step_8k_down_early("rate_step_8k_down_early", 1, 6000000,
                                 [](Env& env) { rate_step(env, 8192, 10.0, -10.0, EARLY); }, Set::Long);
Register rate_step_8k_up_late("rate_step_8k_up_late", 1, 6000000, [](Env& env) { rate_step(env, 8192, -10.0, 10.0, LATE); },
                              Set::Long);
Register rate_step_8k_down_late("rate_step_8k_down_late", 1, 6000000, [](Env& env) { rate_step(env, 8192, 10.0, -10.0, LATE); });

}  // namespace
}  // namespace jdb
