// Patient map: description, image builder and the checker rules
#pragma once

#include <array>
#include <cstdint>
#include <string>
#include <vector>

#include "blw_link.h"

namespace blw {

constexpr int kMapWords = 128;
constexpr int kLoudPoints = 33;
constexpr int kLoudOne = 32768;
constexpr int kLogFrac = 12;
constexpr int kFrameSlotsMin = 6;
constexpr int kFrameSlotsMax = 48;
constexpr int kSlopeBoundStepsPerDb = 16;
constexpr int kNrSlopeMax = 256;
constexpr int kWinWidthMin = 8192;
constexpr double kDbPerLog2 = 6.020599913279624;
// A full-scale tone at a band centre gives a filterbank result of 2^22 with the test filters (gain 2)
constexpr double kFullScaleLog2 = 22.0;

enum Strategy { kCis = 0, kNofM = 1 };

using MapImage = std::array<uint32_t, kMapWords>;

// Acoustic path limits
constexpr int kMapAcBands = 4;
constexpr int kMapAcXovers = 3;
constexpr int kMapAcMpoCeiling = 46341;
constexpr int kMapAcGainMax = 27213;
constexpr int kMapAcAlignMax = 240;
constexpr int kMapAcWordCfg = 21;
constexpr int kMapAcWordOut = 22;
constexpr int kMapAcWordGuard0 = 23;
constexpr int kMapAcWordGuard1 = 24;
constexpr int kMapAcWordBandA = 25;
constexpr int kMapAcWordBandB = 121;

struct AcBandDesc {
  int gain = 0;       // log2 signed Q4.12
  int threshold = 0;  // log2 signed Q4.12 relative to full scale
  int slope = 0;      // Q0.8 fraction of the excess removed
  int attack_shift = 0;
  int release_shift = 0;
};

struct AcDesc {
  bool enable = false;
  bool afc_adapt = false;
  int shift_hz = 0;
  std::array<int, kMapAcXovers> xover{};
  int afc_bulk = 0;
  int lim_release = 0;
  int align_delay = 0;
  int afc_mu = 0;
  int mpo = 0;
  int afc_tap_bound = 0;
  int afc_guard_margin = 0;
  int afc_guard_hold = 0;
  int ovl_window = 0;
  std::array<AcBandDesc, kMapAcBands> band{};
};

struct ChanDesc {
  int electrode = 0;
  bool enable = false;
  int div_code = 0;
  int div_phase = 0;
  int order = 0;
  int gain_offset = 0;
};

struct ElecDesc {
  int t_level = 0;
  int c_level = 0;
  int rate_limit = 0;
  uint32_t charge_limit = 0;
  bool enable = false;
};

struct MapDesc {
  int strategy = kCis;
  int n_select = 0;
  int frame_slots = 6;
  int input_src = 0;
  int bf_mode = 0;
  int phase_width = 20;
  int phase_gap = 4;
  int agg_rate_limit = 24000;
  int min_interval = 1;
  int agc_threshold = 0;
  int agc_slope = 0;
  int agc_fast_attack = 0;
  int agc_fast_release = 0;
  int agc_slow_attack = 0;
  int agc_slow_release = 0;
  int env_alpha = 32768;
  int mix_aux_weight = 0;
  int nr_knee = 0;
  int nr_rise = 0;
  int nr_floor = 0;
  int nr_slope = 0;
  int nr_slew_up = 0;
  int nr_slew_down = 0;
  int win_base = 0;
  int win_width = 0;
  int win_recip = 0;
  int mic_stuck_clocks = 4096;
  int mic_sat_level = 0xFFFF;
  int mic_sat_count = 0xFFFF;
  int mic_mismatch = 0xFF;
  int mic_mismatch_hold = 0xFFFF;
  int mic_recovery_hold = 1024;
  int bf_mu = 0;
  int bf_tap_bound = 0x7FFF;
  int bf_div_margin = 0xFFFF;
  int bf_div_hold = 0xFFFF;
  int bt_timeout = 36;
  int cmd_timeout = 48;
  int cmd_retries = 3;
  int imp_low = 10;
  int imp_high = 200;
  std::array<int, 8> bf_fir{};
  std::array<ChanDesc, 24> chan{};
  std::array<ElecDesc, 24> elec{};
  std::array<int, kLoudPoints> loud_tab{};
  AcDesc ac;
};

// What the checker derives once per map
struct MapDerived {
  int chan_count = 0;
  int pulses_per_frame = 0;
  std::vector<int> order_chan;
  std::array<int, 24> charge_level{};
  std::array<int, 24> elec_chan{};
};

// High-level description that the builder turns into a valid map
struct MapSpec {
  int strategy = kCis;
  int channels = 8;
  int n_select = 0;
  int frame_slots = 8;
  int phase_width = 20;
  int phase_gap = 4;
  std::vector<int> electrodes;
  std::vector<int> order;
  std::vector<int> div_code;
  std::vector<int> div_phase;
  int t_level = 40;
  int c_level = 160;
  double loud_exponent = 1.0;
  double win_base_dbfs = -60.0;
  double win_width_db = 60.0;
  int env_alpha = 32768;
  bool tight_charge = false;
};

// Reason code and index of a check, as MAP_STATUS and MapRejected give them (reason 0 accepts)
struct MapVerdict {
  int reason = 0;
  int index = 0;
};

int current_code(int level);
int charge_level(uint32_t charge_limit, int phase_width);
MapImage build_image(const MapDesc& map);
MapDesc decode_image(const MapImage& image);
MapDerived derive(const MapDesc& map);
std::string check_map(const MapDesc& map);
MapVerdict map_verdict(const MapImage& image);
int divider(const ChanDesc& chan);
MapDesc make_map(const MapSpec& spec);
double loud_fraction(const MapDesc& map, double u);
double level_double(const MapDesc& map, const MapDerived& derived, int chan, double env_log2);
double steps_per_db(const MapDesc& map);

}  // namespace blw
