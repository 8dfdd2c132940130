// Differentiator coefficients for the model, from the generated table.
#include "mth_deriv_coef.h"
#include "mth_model.h"

namespace mth {

std::vector<int32_t> deriv_table(int taps) {
  std::vector<int32_t> c;
  if (taps < kDerivTapsMin || taps > kDerivTapsMax || taps % 2 == 0) return c;
  for (int i = 1; i <= (taps - 1) / 2; ++i) c.push_back(deriv_coef(taps, i));
  return c;
}

}  // namespace mth
