// Receiver model, feedback paths and the closed acoustic loop around one block
#pragma once

#include <array>
#include <complex>
#include <cstdint>
#include <functional>
#include <string>
#include <utility>
#include <vector>

#include "Vblw_top.h"
#include "blw_map.h"
#include "sources.h"

namespace blw {

// The receiver ports may be missing from an older top, so they are reached through these
template <class T>
constexpr auto top_has_rcv_ports(int) -> decltype(std::declval<T&>().rcv_pdm_o, std::declval<T&>().rcv_en_o, bool()) {
  return true;
}
template <class T>
constexpr bool top_has_rcv_ports(long) {
  return false;
}
constexpr bool kTopHasRcvPorts = top_has_rcv_ports<Vblw_top>(0);

template <class T>
void read_rcv_ports(const T& top, int& bit, int& enable) {
  if constexpr (top_has_rcv_ports<T>(0)) {
    bit = top.rcv_pdm_o;
    enable = top.rcv_en_o;
  } else {
    bit = 0;
    enable = 0;
  }
}

// Acoustic registers, fields and events as the interface specification gives them
enum AcReg : uint32_t {
  kRegAcCtrl = 0x0D0,
  kRegAcVolume = 0x0D4,
  kRegAcStatus = 0x0D8,
  kRegAcFault = 0x0DC,
  kRegAfcTapAddr = 0x0E0,
  kRegAfcTapData = 0x0E4,
  kRegAcCounts = 0x0E8,
};
constexpr uint32_t kAcCtrlRcvMute = 1u << 0;
constexpr uint32_t kAcCtrlAfcFreeze = 1u << 1;
constexpr uint32_t kAcCtrlAfcRestart = 1u << 2;
constexpr uint32_t kAcStatusRcvEnabled = 1u << 0;
constexpr uint32_t kAcStatusRcvMuted = 1u << 1;
constexpr uint32_t kAcStatusRamping = 1u << 2;
constexpr uint32_t kAcStatusLimiting = 1u << 3;
constexpr uint32_t kAcStatusPathValid0 = 1u << 4;
constexpr uint32_t kAcStatusPathValid1 = 1u << 5;
constexpr uint32_t kAcStatusAdapting0 = 1u << 6;
constexpr uint32_t kAcStatusAdapting1 = 1u << 7;
constexpr uint32_t kAcStatusAlignInit = 1u << 8;
constexpr uint32_t kAcFaultMpo = 1u << 0;
constexpr uint32_t kAcFaultOverload = 1u << 1;
constexpr uint32_t kAcFaultAlignRam = 1u << 2;
constexpr uint32_t kAcFaultPath = 1u << 3;
constexpr uint32_t kIrqAcFault = 1u << 11;
constexpr uint32_t kIrqAcEvent = 1u << 12;
constexpr uint32_t kAfcTapAutoIncrement = 1u << 31;
constexpr int kEvAcOverload = 0x70;
constexpr int kEvAcPathError = 0x71;
constexpr int kEvAcGuardReset = 0x72;
constexpr int kEvAcRestart = 0x73;
constexpr int kEvFaultAcMpo = 0x85;
constexpr int kEvFaultAcOverload = 0x86;
constexpr int kEvFaultAcRam = 0x87;
constexpr int kEvFaultAcPath = 0x88;
constexpr int kFitPathBase = 1536;
constexpr int kAfcTaps = 64;
constexpr int kAcMpoCeiling = 46341;
constexpr int kAcGainMaxQ12 = 27213;
constexpr int kAcClampScale = 43690;
constexpr int kAcVolumeOne = 32768;
constexpr int kAcVolumeStep = 128;
constexpr uint64_t kAcSampleCycles = 2560;

// The acoustic map fields (words 21 to 28 and 121 to 124). A test writes them into the image
// of an otherwise ordinary map, which put_acoustic then signs with a new CRC.
struct AcBand {
  int gain = 0;
  int threshold = 0;
  int slope = 0;
  int attack_shift = 2;
  int release_shift = 8;
};
struct AcMap {
  bool enable = true;
  bool afc_adapt = false;
  int shift_hz = 0;
  std::array<int, 3> xover{{3, 7, 11}};
  int afc_bulk = 1;
  int lim_release = 10;
  int align_delay = 0;
  int afc_mu = 0;
  int mpo = 46341;
  int afc_tap_bound = 0;
  int afc_guard_margin = 0;
  int afc_guard_hold = 0;
  int ovl_window = 0;
  std::array<AcBand, 4> band{};
};
void put_acoustic(MapImage& image, const AcMap& ac);
void sign_image(MapImage& image);
// crossover frequency of a code, and a level in dB as a log2 Q4.12 field
double crossover_hz(int code);
int log2_field(double db);

// The MPO field as a fraction of full scale, and the field for a level in dBFS
inline double mpo_fraction(int mpo) { return mpo / 65536.0; }
int mpo_field(double dbfs);

// The class-D driver and the receiver as a listener hears them. While rcv_en_o is high the
// driver puts out +1 or -1 of full scale for each cycle of rcv_pdm_o, and with it low the
// driver is off. The receiver and its tube low-pass that level (fourth-order Butterworth at
// 20 kHz, run per cycle), and we average the result over each 96 kHz period.
class ReceiverModel {
 public:
  static constexpr int kDecimation = 640;
  static constexpr double kRate = 96000.0;
  static constexpr double kCornerHz = 20000.0;

  ReceiverModel();
  void clock(int bit, int enable, uint64_t cycle);
  // the low-pass and the average at this frequency, with the average's delay to its window centre
  static std::complex<double> response(double hz);
  static double group_delay_seconds(double hz);
  // cycle at the centre of sample i's window, and the first sample whose window starts at or after a cycle
  double centre_cycle(size_t i) const { return static_cast<double>(origin_) + kDecimation * (i + 0.5) - 0.5; }
  size_t index_after(uint64_t cycle) const;
  // largest |level| after the low-pass, cycle by cycle, over the windows that start in [from, to)
  double peak(uint64_t from, uint64_t to) const;

  std::vector<double> sound;
  std::vector<double> window_peak;
  std::vector<std::pair<uint64_t, int>> enable_edges;
  long cycles_enabled = 0;
  long bits_while_disabled = 0;
  std::function<void(double level, uint64_t cycle)> on_sample;

 private:
  struct Section {
    double a1 = 0.0;
    double a2 = 0.0;
    double a3 = 0.0;
    double k = 0.0;
    double ic1 = 0.0;
    double ic2 = 0.0;
    double step(double input);
  };
  std::array<Section, 2> sections_;
  bool started_ = false;
  uint64_t origin_ = 0;
  int count_ = 0;
  double sum_ = 0.0;
  double window_max_ = 0.0;
  int last_enable_ = 0;
};

enum Fit { kFitClosed = 0, kFitOpen = 1, kFitPhone = 2 };
constexpr int kFits = 3;
const char* fit_name(int fit);
bool fit_from_name(const std::string& name, int& fit);

// The committed feedback path models, taps scaled to full scale, front then rear
struct FeedbackPaths {
  std::array<std::array<std::vector<double>, 2>, kFits> high;
  std::array<std::array<std::vector<double>, 2>, kFits> low;
  std::string problem;
};
const FeedbackPaths& feedback_paths();
std::complex<double> taps_response(const std::vector<double>& taps, double rate, double hz);
// the stronger microphone's largest gain between 100 Hz and 10 kHz, receiver to microphone full scale
double path_peak_db(int fit);

// The receiver's sound carried to each capsule through the feedback path in force. A path
// change takes effect at the next 96 kHz sample. The capsules hear the fed-back sound one
// and a half samples (15.6 us) after the centre of its window, so that both samples of the
// interpolation are known when a capsule asks.
class AcousticLoop {
 public:
  static constexpr double kLagSamples = 1.5;

  AcousticLoop();
  void clock(int bit, int enable, uint64_t cycle);
  void attach(PdmPair& pdm);
  void set_path(int fit, double gain_db = 0.0);
  void change_path_at(uint64_t cycle, int fit, double gain_db);
  double fed_back(int mic, double seconds) const;
  // the path from the receiver's digital level to a capsule's sound, with the harness's own delays
  std::complex<double> loop_response(int mic, double hz) const;

  ReceiverModel receiver;
  // feedback reaches the capsules only while closed
  bool closed = false;
  int fit = kFitClosed;
  double gain_db = 0.0;
  std::array<std::vector<double>, 2> fed;
  struct Change {
    uint64_t cycle = 0;
    int fit = 0;
    double gain_db = 0.0;
  };
  std::vector<Change> pending;
  std::vector<Change> applied;

 private:
  void on_sample(double level, uint64_t cycle);
  std::vector<double> history_;
  size_t head_ = 0;
};

// A tone and the in-band noise and distortion around it in a 96 kHz record, through a
// seven-term Blackman-Harris window. Levels are in dB relative to a full-scale sine.
struct ToneAnalysis {
  double tone_db = -400.0;
  double noise_db = -400.0;
  double worst_hz = 0.0;
  double worst_db = -400.0;
  bool valid = false;
};
ToneAnalysis analyse_tone(const std::vector<double>& record, size_t from, size_t count, double hz, double low_hz,
                          double high_hz);
// amplitude and phase of a sine at hz by least squares over a stretch of samples
double tone_amplitude(const std::vector<double>& record, size_t from, size_t count, double rate, double hz,
                      double* phase = nullptr);
// RMS over a stretch
double rms(const std::vector<double>& record, size_t from, size_t count);

// Magnitudes of the block's own rate changers, from the coefficients of the specification: the
// receiver output's interpolator and a microphone's decimator
double interpolator_gain(double hz);
double decimator_gain(double hz);

// Receiver sample r(n) is heard in microphone samples m(n + k) with k about this many samples
// later, counting only the block's own stages (the fed-back sound's own delay comes on top).
// r(n) is taken at the slot tick that starts slot n + 1 as x[n + 1]. The half-band and linear
// stages give x[j] out as part of the 96 kHz sample w3 of slot j + 2, which enters the CIC at
// enable 100 and is centred 62 enables later, at phase 3,259. The modulator puts it on the pin
// 4 bits and 6 cycles after the next enable, centred half a bit later, and its poles (a
// fourth-order Butterworth low-pass at 0.0633 of the bit rate) add 132 cycles. A front
// microphone sample v[n] is centred 46,439 cycles before phase 0 of slot n: the sound of its
// last bit at phase 241, less 62 bits of CIC and the half-band delays of 9 samples at 96 kHz
// and 31 samples at 48 kHz.
constexpr double kBlockLoopDelaySamples = 3.0 + (3259.0 + 1.0 + 80.0 + 6.0 + 10.0 + 132.0) / 2560.0 + 46439.0 / 2560.0;

// The fitted path of each microphone as fitting software would measure it, for a canceller
// with bulk delay bulk: the feedback path with the harness's receiver and lag and the block's
// rate changers, band-limited at 24 kHz, in Q1.23 words
std::array<std::vector<int32_t>, 2> fitted_path(int fit, double gain_db, int bulk);

}  // namespace blw
