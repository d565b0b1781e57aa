#ifndef TIC_EQ_SOLVE_MODEL_H
#define TIC_EQ_SOLVE_MODEL_H

#include <array>
#include <cstdint>
#include <vector>

namespace eq {

constexpr int kSolveFrac = 30;
constexpr int kSolveW = kSolveFrac + 18;
constexpr int kRecW = kSolveFrac + 2;
constexpr int kMaxOrders = 5;

struct Cplx {
  int64_t re = 0;
  int64_t im = 0;
};

// epoch sums of one mode: S[p][q] for p <= q and U[p]
struct ModeSums {
  std::array<std::array<Cplx, kMaxOrders>, kMaxOrders> s{};
  std::array<Cplx, kMaxOrders> u{};
};

struct SolveSettings {
  uint32_t order_en = 0;
  int ridge = 0;
  std::array<int, kMaxOrders> k_track{};
  std::array<int, kMaxOrders> k_cold{};
  int n_cold = 0;
  int kl = 0;
  std::array<int64_t, kMaxOrders> conv_th{};
  int conv_epochs = 0;
};

// state of the unit that outlives a run
struct SolveLoop {
  int updates = 0;
  int quiet = 0;
  bool converged = false;
};

struct SolveResult {
  bool commit = false;
  // new loop state [p][c] in units of 2^-30, the committed state for a
  // disabled order; empty without a commit
  std::vector<std::vector<int64_t>> state;
  uint32_t held = 0;
  uint32_t clamp = 0;
  bool converged = false;
  // mode estimates A_kp and channel estimates e_cp, for inspection
  std::vector<std::array<Cplx, kMaxOrders>> mode_estimate;
  std::vector<std::array<int64_t, kMaxOrders>> channel_estimate;
};

// one run of the solve and update: modes k = 1 .. M/2 in sums[k - 1], the
// committed state[p][c]
SolveResult eq_solve(int num_ch, int shapes, const std::vector<ModeSums>& sums,
                     const std::vector<std::vector<int64_t>>& state, const SolveSettings& set,
                     SolveLoop& loop);

}  // namespace eq

#endif
