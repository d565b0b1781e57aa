#ifndef TIC_MODEL_SPECTRAL_H
#define TIC_MODEL_SPECTRAL_H

#include <cstdint>
#include <vector>

namespace tic {

namespace spectral {

constexpr int kNb = 512;
constexpr int kHalf = 256;
constexpr int kStages = 8;
constexpr int kMask = 2;
constexpr int kRmax = 65535;

struct Spectrum {
  int32_t re[257];
  int32_t im[257];
  int exp;
};

// f taken modulo 512
bool masked(int f, int num_ch);
int window(int n);
int twiddle_re(int q);
int twiddle_im(int q);

// s[n] of one block, 13-bit signed, n = 0 .. 511
Spectrum transform(const int32_t s[kNb]);

// v_t after stage t (t = 0 .. 8, 0 is the packed z) and the shift sg_t chosen from it
struct StageTrace {
  int32_t re[9][256];
  int32_t im[9][256];
  int sg[9];
};
Spectrum transform_traced(const int32_t s[kNb], StageTrace* trace);

struct ModeSums {
  int64_t ure = 0;
  int64_t uim = 0;
  int64_t vre = 0;
  int64_t vim = 0;
  int64_t s0 = 0;
  int64_t s1 = 0;
  int64_t s2 = 0;
};

// sums of modes 1 .. M/2 at index k - 1; r[f] for f = 0 .. 255, r[256] is masked
std::vector<ModeSums> block_sums(const Spectrum& y, const uint16_t r[256], int num_ch);

// |Y(f)|^2 for f = 1 .. 255
uint32_t power(const Spectrum& y, int f);
// P[f] += sat48u((q << 2E) >>> 16) for f = 1 .. 255, P[0] untouched
void power_add(uint64_t p[256], const Spectrum& y);
void form_weights(const uint64_t p[256], int num_ch, int floor_log2, uint16_t r[256]);

// acc + sh(blk, 16 - 2E), saturating; *sat is set on saturation and never cleared
int64_t fold(int64_t acc, int64_t blk, int exp, bool* sat);
int64_t add_sat(int64_t a, int64_t b, bool* sat);

struct ModeEst {
  bool held;
  int64_t are, aim, bre, bim;
};
ModeEst solve_mode(const ModeSums& epoch, int hold_log2);

// ge[c] and te[c] from the estimates of modes 1 .. M/2
void channel_estimates(const std::vector<ModeEst>& modes, int num_ch, int64_t ge[], int64_t te[]);

// helpers of the loop notation
int64_t sh(int64_t x, int k);
int64_t rnd(int64_t x, int k);
int lo(uint64_t x);
int64_t norm(int64_t x);
int64_t rec(int64_t n);
int cw(int i);
int sw(int i);

}  // namespace spectral

}  // namespace tic

#endif
