// Patient map model
#include "blw_map.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>

#include "blw_crc.h"

namespace blw {

namespace {

uint32_t field(int value, int low, int width) {
  const uint32_t mask = width >= 32 ? 0xFFFFFFFFu : ((1u << width) - 1u);
  return (static_cast<uint32_t>(value) & mask) << low;
}

int extract(uint32_t word, int low, int width) {
  const uint32_t mask = width >= 32 ? 0xFFFFFFFFu : ((1u << width) - 1u);
  return static_cast<int>((word >> low) & mask);
}

int sign_extend(int value, int width) {
  const int sign = 1 << (width - 1);
  return (value ^ sign) - sign;
}

}  // namespace

int current_code(int level) {
  return static_cast<int>(std::lround(100.0 * std::pow(175.0, level / 255.0)));
}

int charge_level(uint32_t charge_limit, int phase_width) {
  int best = -1;
  for (int level = 0; level < 256; ++level)
    if (static_cast<uint64_t>(current_code(level)) * static_cast<uint64_t>(phase_width) <= charge_limit) best = level;
  return best;
}

int divider(const ChanDesc& chan) { return 1 << chan.div_code; }

MapImage build_image(const MapDesc& m) {
  MapImage w{};
  w[0] = field(m.strategy, 0, 1) | field(m.n_select, 1, 5) | field(m.frame_slots, 6, 6) | field(m.input_src, 12, 2) |
         field(m.bf_mode, 14, 2) | field(m.phase_width, 16, 8) | field(m.phase_gap, 24, 8);
  w[1] = field(m.agg_rate_limit, 0, 16) | field(m.min_interval, 16, 8);
  w[2] = field(m.agc_threshold, 0, 18) | field(m.agc_slope, 18, 8);
  w[3] = field(m.agc_fast_attack, 0, 5) | field(m.agc_fast_release, 8, 5) | field(m.agc_slow_attack, 16, 5) |
         field(m.agc_slow_release, 24, 5);
  w[4] = field(m.env_alpha, 0, 16) | field(m.mix_aux_weight, 16, 8);
  w[5] = field(m.nr_knee, 0, 16) | field(m.nr_rise, 16, 16);
  w[6] = field(m.nr_floor, 0, 16) | field(m.nr_slope, 16, 9);
  w[7] = field(m.nr_slew_up, 0, 16) | field(m.nr_slew_down, 16, 16);
  w[8] = field(m.win_base, 0, 18);
  w[9] = field(m.win_width, 0, 16) | field(m.win_recip, 16, 16);
  w[10] = field(m.mic_stuck_clocks, 0, 16) | field(m.mic_sat_level, 16, 16);
  w[11] = field(m.mic_sat_count, 0, 16) | field(m.mic_mismatch, 16, 8);
  w[12] = field(m.mic_mismatch_hold, 0, 16) | field(m.mic_recovery_hold, 16, 16);
  w[13] = field(m.bf_mu, 0, 8) | field(m.bf_tap_bound, 8, 16);
  w[14] = field(m.bf_div_margin, 0, 16) | field(m.bf_div_hold, 16, 16);
  w[15] = field(m.bt_timeout, 0, 8) | field(m.cmd_timeout, 8, 8) | field(m.cmd_retries, 16, 4);
  for (int t = 0; t < 8; ++t) w[16 + t / 2] |= field(m.bf_fir[t], 16 * (t % 2), 16);
  w[20] = field(m.imp_low, 0, 16) | field(m.imp_high, 16, 16);
  for (int c = 0; c < 24; ++c) {
    const ChanDesc& ch = m.chan[c];
    w[32 + c] = field(ch.electrode, 0, 5) | field(ch.enable, 5, 1) | field(ch.div_code, 6, 2) |
                field(ch.div_phase, 8, 3) | field(ch.order, 11, 5) | field(ch.gain_offset, 16, 16);
  }
  for (int e = 0; e < 24; ++e) {
    const ElecDesc& el = m.elec[e];
    w[56 + e] = field(el.t_level, 0, 8) | field(el.c_level, 8, 8) | field(el.rate_limit, 16, 16);
    w[80 + e] = field(static_cast<int>(el.charge_limit), 0, 24) | field(el.enable, 24, 1);
  }
  for (int p = 0; p < kLoudPoints; ++p) w[104 + p / 2] |= field(m.loud_tab[p], 16 * (p % 2), 16);

  // acoustic path
  const AcDesc& a = m.ac;
  w[kMapAcWordCfg] = field(a.enable, 0, 1) | field(a.afc_adapt, 1, 1) | field(a.shift_hz, 2, 5) | field(a.xover[0], 8, 4) |
                  field(a.xover[1], 12, 4) | field(a.xover[2], 16, 4) | field(a.afc_bulk, 20, 6) |
                  field(a.lim_release, 26, 5);
  w[kMapAcWordOut] = field(a.align_delay, 0, 8) | field(a.afc_mu, 8, 8) | field(a.mpo, 16, 16);
  w[kMapAcWordGuard0] = field(a.afc_tap_bound, 0, 16) | field(a.afc_guard_margin, 16, 16);
  w[kMapAcWordGuard1] = field(a.afc_guard_hold, 0, 16) | field(a.ovl_window, 16, 16);
  for (int b = 0; b < kMapAcBands; ++b) {
    const AcBandDesc& band = a.band[b];
    w[kMapAcWordBandA + b] = field(band.gain, 0, 16) | field(band.threshold, 16, 16);
    w[kMapAcWordBandB + b] = field(band.slope, 0, 8) | field(band.attack_shift, 8, 5) | field(band.release_shift, 16, 5);
  }

  uint8_t bytes[4 * (kMapWords - 1)];
  for (int i = 0; i < kMapWords - 1; ++i)
    for (int b = 0; b < 4; ++b) bytes[4 * i + b] = static_cast<uint8_t>(w[i] >> (8 * b));
  w[127] = crc32_bytes(bytes, sizeof bytes);
  return w;
}

MapDesc decode_image(const MapImage& w) {
  MapDesc m;
  m.strategy = extract(w[0], 0, 1);
  m.n_select = extract(w[0], 1, 5);
  m.frame_slots = extract(w[0], 6, 6);
  m.input_src = extract(w[0], 12, 2);
  m.bf_mode = extract(w[0], 14, 2);
  m.phase_width = extract(w[0], 16, 8);
  m.phase_gap = extract(w[0], 24, 8);
  m.agg_rate_limit = extract(w[1], 0, 16);
  m.min_interval = extract(w[1], 16, 8);
  m.agc_threshold = sign_extend(extract(w[2], 0, 18), 18);
  m.agc_slope = extract(w[2], 18, 8);
  m.agc_fast_attack = extract(w[3], 0, 5);
  m.agc_fast_release = extract(w[3], 8, 5);
  m.agc_slow_attack = extract(w[3], 16, 5);
  m.agc_slow_release = extract(w[3], 24, 5);
  m.env_alpha = extract(w[4], 0, 16);
  m.mix_aux_weight = extract(w[4], 16, 8);
  m.nr_knee = extract(w[5], 0, 16);
  m.nr_rise = extract(w[5], 16, 16);
  m.nr_floor = extract(w[6], 0, 16);
  m.nr_slope = extract(w[6], 16, 9);
  m.nr_slew_up = extract(w[7], 0, 16);
  m.nr_slew_down = extract(w[7], 16, 16);
  m.win_base = sign_extend(extract(w[8], 0, 18), 18);
  m.win_width = extract(w[9], 0, 16);
  m.win_recip = extract(w[9], 16, 16);
  m.mic_stuck_clocks = extract(w[10], 0, 16);
  m.mic_sat_level = extract(w[10], 16, 16);
  m.mic_sat_count = extract(w[11], 0, 16);
  m.mic_mismatch = extract(w[11], 16, 8);
  m.mic_mismatch_hold = extract(w[12], 0, 16);
  m.mic_recovery_hold = extract(w[12], 16, 16);
  m.bf_mu = extract(w[13], 0, 8);
  m.bf_tap_bound = extract(w[13], 8, 16);
  m.bf_div_margin = extract(w[14], 0, 16);
  m.bf_div_hold = extract(w[14], 16, 16);
  m.bt_timeout = extract(w[15], 0, 8);
  m.cmd_timeout = extract(w[15], 8, 8);
  m.cmd_retries = extract(w[15], 16, 4);
  for (int t = 0; t < 8; ++t) m.bf_fir[t] = sign_extend(extract(w[16 + t / 2], 16 * (t % 2), 16), 16);
  m.imp_low = extract(w[20], 0, 16);
  m.imp_high = extract(w[20], 16, 16);
  for (int c = 0; c < 24; ++c) {
    ChanDesc& ch = m.chan[c];
    ch.electrode = extract(w[32 + c], 0, 5);
    ch.enable = extract(w[32 + c], 5, 1);
    ch.div_code = extract(w[32 + c], 6, 2);
    ch.div_phase = extract(w[32 + c], 8, 3);
    ch.order = extract(w[32 + c], 11, 5);
    ch.gain_offset = sign_extend(extract(w[32 + c], 16, 16), 16);
  }
  for (int e = 0; e < 24; ++e) {
    ElecDesc& el = m.elec[e];
    el.t_level = extract(w[56 + e], 0, 8);
    el.c_level = extract(w[56 + e], 8, 8);
    el.rate_limit = extract(w[56 + e], 16, 16);
    el.charge_limit = static_cast<uint32_t>(extract(w[80 + e], 0, 24));
    el.enable = extract(w[80 + e], 24, 1);
  }
  for (int p = 0; p < kLoudPoints; ++p) m.loud_tab[p] = extract(w[104 + p / 2], 16 * (p % 2), 16);

  // acoustic path
  AcDesc& a = m.ac;
  a.enable = extract(w[kMapAcWordCfg], 0, 1);
  a.afc_adapt = extract(w[kMapAcWordCfg], 1, 1);
  a.shift_hz = extract(w[kMapAcWordCfg], 2, 5);
  for (int x = 0; x < kMapAcXovers; ++x) a.xover[x] = extract(w[kMapAcWordCfg], 8 + 4 * x, 4);
  a.afc_bulk = extract(w[kMapAcWordCfg], 20, 6);
  a.lim_release = extract(w[kMapAcWordCfg], 26, 5);
  a.align_delay = extract(w[kMapAcWordOut], 0, 8);
  a.afc_mu = extract(w[kMapAcWordOut], 8, 8);
  a.mpo = extract(w[kMapAcWordOut], 16, 16);
  a.afc_tap_bound = extract(w[kMapAcWordGuard0], 0, 16);
  a.afc_guard_margin = extract(w[kMapAcWordGuard0], 16, 16);
  a.afc_guard_hold = extract(w[kMapAcWordGuard1], 0, 16);
  a.ovl_window = extract(w[kMapAcWordGuard1], 16, 16);
  for (int b = 0; b < kMapAcBands; ++b) {
    AcBandDesc& band = a.band[b];
    band.gain = sign_extend(extract(w[kMapAcWordBandA + b], 0, 16), 16);
    band.threshold = sign_extend(extract(w[kMapAcWordBandA + b], 16, 16), 16);
    band.slope = extract(w[kMapAcWordBandB + b], 0, 8);
    band.attack_shift = extract(w[kMapAcWordBandB + b], 8, 5);
    band.release_shift = extract(w[kMapAcWordBandB + b], 16, 5);
  }
  return m;
}

MapDerived derive(const MapDesc& m) {
  MapDerived d;
  d.elec_chan.fill(-1);
  std::vector<std::pair<int, int>> by_order;
  for (int c = 0; c < 24; ++c) {
    if (!m.chan[c].enable) continue;
    ++d.chan_count;
    by_order.push_back({m.chan[c].order, c});
    if (m.chan[c].electrode < 24) d.elec_chan[m.chan[c].electrode] = c;
  }
  std::sort(by_order.begin(), by_order.end());
  for (auto& entry : by_order) d.order_chan.push_back(entry.second);
  d.pulses_per_frame = m.strategy == kNofM ? m.n_select : d.chan_count;
  for (int e = 0; e < 24; ++e) d.charge_level[e] = charge_level(m.elec[e].charge_limit, m.phase_width);
  return d;
}

double loud_fraction(const MapDesc& m, double u) {
  u = std::clamp(u, 0.0, 1.0);
  const double position = u * 32.0;
  const int index = std::min(31, static_cast<int>(position));
  const double fraction = position - index;
  const double low = m.loud_tab[index];
  const double high = m.loud_tab[index + 1];
  return (low + (high - low) * fraction) / kLoudOne;
}

double level_double(const MapDesc& m, const MapDerived& d, int chan, double env_log2) {
  const ChanDesc& ch = m.chan[chan];
  const ElecDesc& el = m.elec[ch.electrode];
  const double x = env_log2 + static_cast<double>(ch.gain_offset) / (1 << kLogFrac);
  const double base = static_cast<double>(m.win_base) / (1 << kLogFrac);
  const double width = static_cast<double>(m.win_width) / (1 << kLogFrac);
  const double u = (x - base) / width;
  double level = el.t_level + (el.c_level - el.t_level) * loud_fraction(m, u);
  level = std::min(level, static_cast<double>(el.c_level));
  level = std::min(level, static_cast<double>(std::max(0, d.charge_level[ch.electrode])));
  return level;
}

double steps_per_db(const MapDesc& m) {
  double steepest = 0.0;
  for (int i = 0; i < 32; ++i)
    steepest = std::max(steepest, 32.0 * (m.loud_tab[i + 1] - m.loud_tab[i]) / static_cast<double>(kLoudOne));
  double worst = 0.0;
  const double width_db = static_cast<double>(m.win_width) / (1 << kLogFrac) * kDbPerLog2;
  for (int c = 0; c < 24; ++c) {
    if (!m.chan[c].enable) continue;
    const ElecDesc& el = m.elec[m.chan[c].electrode];
    worst = std::max(worst, (el.c_level - el.t_level) * steepest / width_db);
  }
  return worst;
}

// The rules of the map checker, as the specification states them, in the model's own words
std::string check_map(const MapDesc& m) {
  const MapDerived d = derive(m);
  if (d.chan_count < 4 || d.chan_count > 24) return "channel count";
  bool used[24] = {};
  for (int c = 0; c < 24; ++c) {
    if (!m.chan[c].enable) continue;
    const int e = m.chan[c].electrode;
    if (e >= 24 || !m.elec[e].enable || used[e]) return "electrode";
    used[e] = true;
    if (m.chan[c].div_phase >= divider(m.chan[c])) return "divider phase";
  }
  if (m.strategy == kNofM && (m.n_select < 1 || m.n_select > d.chan_count)) return "n range";
  std::vector<bool> seen(24, false);
  for (int c = 0; c < 24; ++c) {
    if (!m.chan[c].enable) continue;
    if (m.chan[c].order >= d.chan_count || seen[m.chan[c].order]) return "order";
    seen[m.chan[c].order] = true;
  }
  for (int c = 0; c < 24; ++c)
    if (m.chan[c].enable && m.elec[m.chan[c].electrode].t_level > m.elec[m.chan[c].electrode].c_level) return "T above C";
  if (m.win_width < kWinWidthMin ||
      std::llabs(static_cast<long long>(m.win_width) * m.win_recip - (1LL << 28)) > m.win_width)
    return "window";
  // the checker's integer form of 16 steps per dB, with 3083 / 512 for 20 log10(2)
  int steepest = 0;
  for (int i = 0; i < 32; ++i) steepest = std::max(steepest, m.loud_tab[i + 1] - m.loud_tab[i]);
  for (int c = 0; c < 24; ++c) {
    if (!m.chan[c].enable) continue;
    const ElecDesc& el = m.elec[m.chan[c].electrode];
    if (static_cast<long long>(el.c_level - el.t_level) * steepest * 2048 > static_cast<long long>(m.win_width) * 16 * 3083)
      return "slope";
  }
  if (m.nr_slope > kNrSlopeMax) return "nr slope";
  for (int p = 1; p < kLoudPoints; ++p)
    if (m.loud_tab[p] < m.loud_tab[p - 1] || m.loud_tab[p] > kLoudOne) return "loudness table";
  const int f = m.frame_slots;
  if (f < kFrameSlotsMin || f > kFrameSlotsMax || f < d.pulses_per_frame) return "frame length";
  if (2 * m.phase_width + m.phase_gap + 8 > 128 || m.phase_width == 0) return "pulse width";
  double aggregate = 0.0;
  for (int c = 0; c < 24; ++c) {
    if (!m.chan[c].enable) continue;
    const int fd = f * divider(m.chan[c]);
    const ElecDesc& el = m.elec[m.chan[c].electrode];
    if (24000 > static_cast<long>(el.rate_limit) * fd) return "electrode rate";
    const int interval = m.strategy == kCis ? fd : fd - d.pulses_per_frame + 1;
    if (interval < m.min_interval) return "interval";
    aggregate += 24000.0 / fd;
  }
  if (m.strategy == kNofM) aggregate = 24000.0 * d.pulses_per_frame / f;
  if (aggregate > m.agg_rate_limit + 1e-9) return "aggregate rate";
  // level 0 draws 10 uA, so a limit below 100 x phase_width leaves no legal level at all
  for (int c = 0; c < 24; ++c)
    if (m.chan[c].enable && m.elec[m.chan[c].electrode].charge_limit < 100u * static_cast<uint32_t>(m.phase_width))
      return "charge floor";
  // an ack can take 31 slots, so a shorter timeout would retry a command that is still being answered
  if (m.cmd_timeout < 32) return "cmd timeout";
  if (m.ac.enable) {
    if (m.ac.mpo < 1 || m.ac.mpo > kMapAcMpoCeiling) return "ac mpo";
    for (const AcBandDesc& band : m.ac.band)
      if (band.gain > kMapAcGainMax) return "ac gain";
    if (m.ac.afc_bulk < 1 || m.ac.align_delay > kMapAcAlignMax) return "ac delay";
    if (!(m.ac.xover[0] < m.ac.xover[1] && m.ac.xover[1] < m.ac.xover[2])) return "ac crossover";
  }
  return "";
}

MapDesc make_map(const MapSpec& s) {
  MapDesc m;
  m.strategy = s.strategy;
  m.frame_slots = s.frame_slots;
  m.n_select = s.strategy == kNofM ? s.n_select : 0;
  m.phase_width = s.phase_width;
  m.phase_gap = s.phase_gap;
  m.env_alpha = s.env_alpha;
  m.win_base = static_cast<int>(std::lround((kFullScaleLog2 + s.win_base_dbfs / kDbPerLog2) * (1 << kLogFrac)));
  m.win_width = static_cast<int>(std::lround(s.win_width_db / kDbPerLog2 * (1 << kLogFrac)));
  m.win_recip = static_cast<int>(std::lround(268435456.0 / m.win_width));
  for (int p = 0; p < kLoudPoints; ++p)
    m.loud_tab[p] = static_cast<int>(std::lround(kLoudOne * std::pow(p / 32.0, s.loud_exponent)));

  int min_interval = 255;
  double aggregate = 0.0;
  for (int c = 0; c < s.channels; ++c) {
    ChanDesc& ch = m.chan[c];
    ch.enable = true;
    ch.electrode = c < static_cast<int>(s.electrodes.size()) ? s.electrodes[c] : 23 - c;
    ch.order = c < static_cast<int>(s.order.size()) ? s.order[c] : c;
    ch.div_code = c < static_cast<int>(s.div_code.size()) ? s.div_code[c] : 0;
    ch.div_phase = c < static_cast<int>(s.div_phase.size()) ? s.div_phase[c] : 0;
  }
  const int pulses = s.strategy == kNofM ? s.n_select : s.channels;
  for (int c = 0; c < s.channels; ++c) {
    const ChanDesc& ch = m.chan[c];
    ElecDesc& el = m.elec[ch.electrode];
    const int fd = s.frame_slots * divider(ch);
    el.enable = true;
    el.t_level = s.t_level;
    el.c_level = s.c_level;
    el.rate_limit = (24000 + fd - 1) / fd;
    const uint64_t at_c = static_cast<uint64_t>(current_code(s.c_level)) * s.phase_width;
    const uint64_t above = static_cast<uint64_t>(current_code(std::min(255, s.c_level + 1))) * s.phase_width;
    const uint64_t below = static_cast<uint64_t>(current_code(std::max(0, s.c_level - 12))) * s.phase_width;
    const uint64_t below_next = static_cast<uint64_t>(current_code(std::max(0, s.c_level - 11))) * s.phase_width;
    // Limits sit halfway between two table entries, so a table that rounds differently still agrees
    el.charge_limit = static_cast<uint32_t>(s.tight_charge && (c % 3 == 1) ? (below + below_next) / 2 : (at_c + above) / 2);
    el.charge_limit = std::min<uint32_t>(el.charge_limit, 0xFFFFFF);
    const int interval = s.strategy == kCis ? fd : fd - pulses + 1;
    min_interval = std::min(min_interval, interval);
    aggregate += 24000.0 / fd;
  }
  if (s.strategy == kNofM) aggregate = 24000.0 * pulses / s.frame_slots;
  m.min_interval = std::max(1, min_interval);
  m.agg_rate_limit = static_cast<int>(std::min(65535.0, std::ceil(aggregate)));
  return m;
}

// The checker's verdict in the priority order of the interface, each rule remembering its first
// failing channel, electrode or table point
MapVerdict map_verdict(const MapImage& image) {
  uint8_t bytes[4 * (kMapWords - 1)];
  for (int i = 0; i < kMapWords - 1; ++i)
    for (int b = 0; b < 4; ++b) bytes[4 * i + b] = static_cast<uint8_t>(image[i] >> (8 * b));
  if (crc32_bytes(bytes, sizeof bytes) != image[kMapWords - 1]) return {1, 0};

  const MapDesc m = decode_image(image);
  const MapDerived d = derive(m);
  const int chans = d.chan_count;
  const int pulses = m.strategy == kNofM ? m.n_select : chans;
  const int f = m.frame_slots;
  if (chans < 4 || chans > 24) return {2, 0};

  bool used[32] = {};
  for (int c = 0; c < 24; ++c) {
    if (!m.chan[c].enable) continue;
    const int e = m.chan[c].electrode;
    if (e >= 24 || !m.elec[e].enable || used[e]) return {3, c};
    used[e] = true;
  }
  if (m.strategy == kNofM && (m.n_select == 0 || m.n_select > chans)) return {4, 0};
  bool seen[32] = {};
  for (int c = 0; c < 24; ++c) {
    if (!m.chan[c].enable) continue;
    if (m.chan[c].order >= chans || seen[m.chan[c].order]) return {5, c};
    seen[m.chan[c].order] = true;
  }
  for (int c = 0; c < 24; ++c)
    if (m.chan[c].enable && m.chan[c].div_phase >= divider(m.chan[c])) return {16, c};
  if (f < kFrameSlotsMin || f > kFrameSlotsMax || f < pulses) return {8, 0};
  if (2 * m.phase_width + m.phase_gap + 8 > 128) return {9, 0};
  for (int c = 0; c < 24; ++c)
    if (m.chan[c].enable &&
        static_cast<long long>(m.elec[m.chan[c].electrode].rate_limit) * f * divider(m.chan[c]) < 24000)
      return {10, c};
  for (int c = 0; c < 24; ++c) {
    if (!m.chan[c].enable) continue;
    const int span = f * divider(m.chan[c]);
    if (m.strategy == kCis ? span < m.min_interval : span + 1 < m.min_interval + pulses) return {11, c};
  }
  long long aggregate = 0;
  for (int c = 0; c < 24; ++c)
    if (m.chan[c].enable) aggregate += 192000 / divider(m.chan[c]);
  if (m.strategy == kNofM ? static_cast<long long>(pulses) * 24000 > static_cast<long long>(m.agg_rate_limit) * f
                          : aggregate > static_cast<long long>(m.agg_rate_limit) * f * 8)
    return {12, 0};
  if (m.win_width < kWinWidthMin ||
      std::llabs(static_cast<long long>(m.win_width) * m.win_recip - (1LL << 28)) > m.win_width)
    return {13, 0};
  if (m.nr_slope > kNrSlopeMax) return {14, 0};
  for (int p = 0; p < kLoudPoints; ++p)
    if (m.loud_tab[p] > kLoudOne || (p > 0 && m.loud_tab[p] < m.loud_tab[p - 1])) return {15, p};
  for (int e = 0; e < 24; ++e)
    if (m.elec[e].enable && m.elec[e].t_level > m.elec[e].c_level) return {6, e};
  int steepest = 0;
  for (int p = 0; p + 1 < kLoudPoints; ++p) steepest = std::max(steepest, m.loud_tab[p + 1] - m.loud_tab[p]);
  for (int e = 0; e < 24; ++e)
    if (m.elec[e].enable && static_cast<long long>(m.elec[e].c_level - m.elec[e].t_level) * steepest * 2048 >
                                static_cast<long long>(m.win_width) * 16 * 3083)
      return {7, e};
  for (int e = 0; e < 24; ++e)
    if (used[e] && m.elec[e].charge_limit < 100u * static_cast<uint32_t>(m.phase_width)) return {18, e};
  if (m.cmd_timeout < 32) return {19, 0};
  // the acoustic rules count only with the path on, so a map without it checks as before
  if (!m.ac.enable) return {0, 0};
  if (m.ac.mpo == 0 || m.ac.mpo > kMapAcMpoCeiling) return {21, 0};
  for (int b = 0; b < kMapAcBands; ++b)
    if (m.ac.band[b].gain > kMapAcGainMax) return {22, b};
  if (m.ac.afc_bulk == 0 || m.ac.align_delay > kMapAcAlignMax) return {23, 0};
  if (!(m.ac.xover[0] < m.ac.xover[1] && m.ac.xover[1] < m.ac.xover[2])) return {24, 0};
  return {0, 0};
}

}  // namespace blw
