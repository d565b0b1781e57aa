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

// beat tables from the window, and the kernel R(x) they are taken from
constexpr int kBeatFrac = 64;
constexpr int kBeatThr = 32;
constexpr int kBeatRn = 33;
constexpr int kBeatRi = 161;
constexpr int kBeatLo = 4;
constexpr int kBeatHi = 252;
constexpr int kBeatRiseLog2 = 6;
constexpr int kBeatBins = 2;
constexpr int kBeatExpMax = 3;
double kernel(double x);
int beat_thr(int i);
int beat_rn(int i);
int beat_ri(int i);

// beat context of one forming: line bin b, mode k, mirror mi, fq in 1/64 bin and the factor F
struct BeatCtx {
  bool valid = false;
  int bin = 0;
  int mode = 0;
  bool mirror = false;
  int freq = 0;
  int64_t factor = 0;
};

// what the line search saw, for the tests
struct BeatLine {
  int bin = -1;       // largest P over the unmasked bins of 4 .. 252, -1 when none
  bool line = false;  // the peak tests hold
  int frac = 0;       // x
  int multiple = 0;   // m
  int offset = 0;     // e
};
BeatCtx beat_line(const uint64_t p[256], int num_ch, BeatLine* seen = nullptr);

// pre, pim, q, tre, tim and tq of Y(b), present when the context is valid
struct BeatBlock {
  bool valid = false;
  int64_t pre = 0;
  int64_t pim = 0;
  int64_t q = 0;
  int64_t tre = 0;
  int64_t tim = 0;
  int64_t tq = 0;
};
BeatBlock beat_products(const Spectrum& y, const BeatCtx& ctx);

struct BeatSums {
  int64_t pre = 0;
  int64_t pim = 0;
  int64_t q = 0;
  int64_t tre = 0;
  int64_t tim = 0;
  int64_t tq = 0;
  uint32_t n = 0;
};
// a used block at dE = E - Er; false when |dE| > 3 and nothing is added
bool beat_add(BeatSums& acc, const BeatBlock& blk, int de, bool* sat);
void beat_fold(BeatSums& acc, const BeatSums& win, bool* sat);

// the terms of the beat row, for the tests
struct BeatRow {
  bool formed = false;
  bool steady = false;  // the steadiness test held
  int mode = 0;  // k
  int64_t zre = 0, zim = 0;  // z in 2^-24
  int64_t hre = 0, him = 0;  // H in 2^-24, conjugated for a mirror
  int nu = 0;                // 1/64 bin
  ModeSums delta;
};
// adds the beat row to the sums of its mode, modes 1 .. M/2 at index k - 1
BeatRow beat_row(const BeatSums& sums, const BeatCtx& ctx, std::vector<ModeSums>& modes);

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
