// =============================================================================
// harness.cpp : femtosecond system harness around vp_top instances
// =============================================================================
#include "harness.h"

#include <algorithm>
#include <cmath>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>

#include "Vvp_top.h"
#include "verilated.h"
#include "verilated_vpi.h"

namespace vp {

// Wide ports
template <std::size_t N>
inline uint64_t port_bits(const VlWide<N>& value, unsigned lsb, unsigned width) {
  uint64_t out = 0;
  for (unsigned b = 0; b < width; ++b) {
    const unsigned bit = lsb + b;
    out |= static_cast<uint64_t>((value[bit / 32] >> (bit % 32)) & 1u) << b;
  }
  return out;
}

Report report;

// =============================================================================
// Report
// =============================================================================

void Report::fail(const char* fmt, ...) {
  ++errors;
  if (shown >= 200) return;
  ++shown;
  va_list args;
  va_start(args, fmt);
  std::printf("FAIL ");
  std::vprintf(fmt, args);
  std::printf("\n");
  va_end(args);
}

void Report::figure(const char* name, double value, const char* unit) {
  std::printf("FIGURE %-28s %14.4f %s\n", name, value, unit);
}

void Report::info(const char* fmt, ...) {
  va_list args;
  va_start(args, fmt);
  std::printf("  ");
  std::vprintf(fmt, args);
  std::printf("\n");
  va_end(args);
}

// =============================================================================
// Master and link
// =============================================================================

Master::Master(double ppm, double period_cycles, unsigned m, int64_t t0_fs)
    : cycle_fs_(kNominalCycleFs / (1.0 + ppm * 1e-6)), period_cycles_(period_cycles), m_(m), t0_fs_(t0_fs) {}

MasterLink::MasterLink(Master& master_in, double delay, double jitter, uint64_t seed)
    : master(master_in), delay_fs(delay), jitter_fs(jitter), rng_(seed) {}

uint32_t MasterLink::hop_correction() const {
  return static_cast<uint32_t>(std::llround(delay_fs / (master.cycle_fs() / 128.0))) & 0xFFFFFF;
}

void MasterLink::generate_until(int64_t t_fs) {
  while (true) {
    const double zero = master.frame_zero_fs(next_frame);
    if (zero + delay_fs - 9e8 > static_cast<double>(t_fs)) break;
    const unsigned j = next_frame++;

    // Default plan
    FramePlan plan;
    plan.frame.type = kSync;
    plan.frame.corr_valid = corr_valid;
    plan.frame.seq = (master.seq0 + j + static_cast<unsigned>(seq_skip)) & 0xFF;
    plan.frame.n_active = master.n_active;
    plan.frame.corr = hop_correction();
    if (hook) hook(j, plan);
    if (!plan.send) continue;

    // Chips
    std::vector<uint8_t> bits = plan.raw_bits.empty() ? encode_bits(plan.frame) : plan.raw_bits;
    std::vector<uint8_t> chips = manchester(bits);
    for (unsigned c : plan.flips) {
      if (c < chips.size()) chips[c] ^= 1u;
    }
    if (plan.truncate_chips >= 0 && static_cast<size_t>(plan.truncate_chips) < chips.size()) {
      chips.resize(static_cast<size_t>(plan.truncate_chips));
    }

    // Transitions at the receiver
    const double chip_fs = kChipCycles * master.cycle_fs();
    const double lead = zero + plan.offset_fs + delay_fs;
    LinkFrame lf;
    lf.index = j;
    lf.plan = plan;
    *lf.chips = chips;
    const int frame_id = static_cast<int>(line.frames.size());
    bool level = false;
    bool first = true;
    for (size_t c = 0; c <= chips.size(); ++c) {
      const bool next = c < chips.size() ? chips[c] != 0 : false;
      if (next == level) continue;
      double t = lead + static_cast<double>(c) * chip_fs;
      if (plan.jitter) t += jitter_fs * gauss_(rng_);
      Transition tr;
      tr.t = std::llround(t);
      if (!line.transitions.empty() && tr.t <= line.transitions.back().t) tr.t = line.transitions.back().t + 1;
      tr.level = next;
      tr.frame = frame_id;
      tr.chip = static_cast<int>(c);
      line.transitions.push_back(tr);
      if (first) {
        lf.lead_fs = tr.t;
        first = false;
      }
      lf.end_fs = tr.t;
      level = next;
    }
    line.frames.push_back(lf);
  }
  line.generated_until = t_fs;
}

// =============================================================================
// Module instance
// =============================================================================

Dut::Dut(VerilatedContext* context, const std::string& name_in, double ppm, int64_t t0_fs, uint64_t seed)
    : name(name_in),
      top_(new Vvp_top{context, name_in.c_str()}),
      cycle_fs_(kNominalCycleFs / (1.0 + ppm * 1e-6)),
      t0_fs_(t0_fs),
      rng_(seed) {
  top_->clk_i = 0;
  top_->rst_ni = 0;
  top_->test_en_i = 0;
  top_->psel_i = 0;
  top_->penable_i = 0;
  top_->pwrite_i = 0;
  top_->paddr_i = 0;
  top_->pwdata_i = 0;
  top_->pstrb_i = 0;
  top_->pprot_i = 0;
  top_->s_axis_tvalid_i = 0;
  top_->s_axis_tdata_i = 0;
  top_->up_rx_i = 0;
  top_->up_tdc_valid_i = 0;
  top_->up_tdc_code_i = 0;
  top_->dn_rx_i = 0;
  top_->dn_tdc_valid_i = 0;
  top_->dn_tdc_code_i = 0;
  top_->fault_i = 0;
  top_->rst_ni = 1;
  top_->eval();

  // Reset asserted with a falling edge, as at power-up
  top_->rst_ni = 0;
  top_->eval();

  // Build parameters from the port widths
  const std::string scope = name + ".vp_top.";
  vpiHandle code = vpi_handle_by_name(const_cast<PLI_BYTE8*>((scope + "up_tdc_code_i").c_str()), nullptr);
  vpiHandle strobe_h = vpi_handle_by_name(const_cast<PLI_BYTE8*>((scope + "gate_strobe_o").c_str()), nullptr);
  if (!code || !strobe_h) {
    std::printf("FAIL cannot find the ports of %s through VPI\n", name.c_str());
    std::exit(2);
  }
  fine_w = static_cast<unsigned>(vpi_get(vpiSize, code));
  nleg = static_cast<unsigned>(vpi_get(vpiSize, strobe_h));
  nph = nleg / 2;
  fine.assign(nleg, 0);
  prev_fine_.assign(nleg, 0);
  legs.assign(nleg, {});
  leg_on.assign(nleg, false);
  model = std::make_unique<BlockModel>(nph, fine_w);
  model->trace = std::getenv("VP_TRACE") != nullptr;
  model->name = name;
  find_gates();
}

Dut::~Dut() {
  finish();
  delete top_;
}

void Dut::finish() {
  if (finished_) return;
  finished_ = true;
  top_->final();
}

int64_t Dut::edge_fs(int64_t m) const {
  return t0_fs_ + static_cast<int64_t>(std::llround(static_cast<long double>(m) * cycle_fs_));
}

double Dut::fine_to_fs(int64_t fine_t) const {
  const int64_t c = fine_t >> fine_w;
  const int64_t f = fine_t & ((int64_t{1} << fine_w) - 1);
  return static_cast<double>(edge_fs(origin_ + c)) + static_cast<double>(f) * fine_fs();
}

void Dut::assert_reset() {
  rst_ = false;
  release_pending_ = false;
  top_->rst_ni = 0;
  top_->eval();
  read_outputs();
}

void Dut::release_reset() { release_pending_ = true; }

std::shared_ptr<ApbOp> Dut::apb(bool write, uint32_t addr, uint32_t data, unsigned strb) {
  auto op = std::make_shared<ApbOp>();
  op->write = write;
  op->addr = addr;
  op->data = data;
  op->strb = strb;
  apb_queue_.push_back(op);
  return op;
}

// =============================================================================
// Gating share through VPI
// =============================================================================

namespace {

void walk_modules(vpiHandle module, std::vector<std::string>& out) {
  out.push_back(vpi_get_str(vpiFullName, module));
  // Generate scopes too, so that a gate inside a generate loop is found
  if (vpiHandle it = vpi_iterate(vpiInternalScope, module)) {
    while (vpiHandle child = vpi_scan(it)) walk_modules(child, out);
  }
}

}  // namespace

void Dut::find_gates() {
  std::vector<std::string> scopes;
  if (vpiHandle it = vpi_iterate(vpiModule, nullptr)) {
    while (vpiHandle h = vpi_scan(it)) {
      const std::string full = vpi_get_str(vpiFullName, h);
      if (full.rfind(name + ".", 0) == 0) walk_modules(h, scopes);
    }
  }
  for (const std::string& scope : scopes) {
    vpiHandle flops = vpi_handle_by_name(const_cast<PLI_BYTE8*>((scope + ".GatedFlops").c_str()), nullptr);
    vpiHandle en = vpi_handle_by_name(const_cast<PLI_BYTE8*>((scope + ".en_seen").c_str()), nullptr);
    if (!flops || !en) continue;
    s_vpi_value v;
    v.format = vpiIntVal;
    vpi_get_value(flops, &v);
    gate_handles_.push_back(en);
    gate_flops_.push_back(static_cast<unsigned>(v.value.integer));
    gate_scopes.push_back(scope.substr(name.size() + 1));
    gate_flop_counts.push_back(static_cast<unsigned>(v.value.integer));
    gate_enabled_cycles.push_back(0);
    gated_total += v.value.integer;
  }
  gated_cells = static_cast<unsigned>(gate_handles_.size());
}

void Dut::count_gates() {
  if (gate_handles_.empty() || !rst_) return;
  double enabled = 0;
  for (size_t i = 0; i < gate_handles_.size(); ++i) {
    s_vpi_value v;
    v.format = vpiIntVal;
    vpi_get_value(static_cast<vpiHandle>(gate_handles_[i]), &v);
    if (v.value.integer & 1) {
      enabled += gate_flops_[i];
      ++gate_enabled_cycles[i];
    }
  }
  gated_enabled += enabled;
  ++gated_samples;
}

// =============================================================================
// Line front end, sampler and TDC
// =============================================================================

void Dut::classify_line(FrontEnd& fe, bool en) {
  if (!fe.line) return;
  const int64_t m = edge_;
  const int64_t t_lo = edge_fs(m);
  const int64_t t_hi = edge_fs(m + 1);

  // Front end follows the enable of the previous cycle
  if (en && !fe.en_prev) {
    fe.en_rise_fs = edge_fs(m - 1);
    fe.on_fs = fe.en_rise_fs + static_cast<int64_t>(wake_fs);
  }
  if (!en) fe.on_fs = -1;
  fe.en_prev = en;

  auto deliver = [&](int64_t t, bool lvl, int frame_id, int chip) {
    const int64_t low_fs = fe.low_fs;
    fe.level = lvl;
    if (!lvl) fe.low_fs = t;
    const double dt = static_cast<double>(t - t_lo);
    const double to_end = static_cast<double>(t_hi - t);
    int sampler = 0;
    LinkFrame* lf = nullptr;
    if (frame_id >= 0) lf = &fe.line->frames[static_cast<size_t>(frame_id)];
    if (!lf) {
      for (auto it = fe.line->frames.rbegin(); it != fe.line->frames.rend(); ++it) {
        if (it->lead_fs <= t && t <= it->end_fs + 1) {
          lf = &*it;
          break;
        }
      }
    }
    if (lf) sampler = lf->plan.sampler;
    int64_t seen = m + 1;
    if (dt < aperture_fs && (sampler < 0 || (sampler == 0 && (rng_() & 1)))) seen = m;
    if (to_end < aperture_fs && (sampler > 0 || (sampler == 0 && (rng_() & 1)))) seen = m + 2;
    fe.seen.push_back({seen, lvl});
    if (!lvl) return;

    // TDC report and the frame for the model
    const unsigned max_code = (1u << fine_w) - 1;
    const unsigned code = std::min<unsigned>(static_cast<unsigned>(dt / fine_fs()), max_code);
    bool leading = false;
    bool own = false;
    bool partial = false;
    if (lf && (!lf->seen || lf->seen_on_fs != fe.on_fs)) {
      leading = true;
      own = !lf->seen && t == lf->lead_fs;
      lf->seen = true;
      lf->seen_on_fs = fe.on_fs;
    }

    // Only an enable rising on a line not yet idle opens a partial frame
    if (leading) partial = static_cast<double>(t - low_fs) < 16 * cycle_fs_ && fe.en_rise_fs > low_fs;

    // Tail of a frame taken as a frame of its own, from the chip the sampler sees first
    std::shared_ptr<const std::vector<uint8_t>> chips;
    bool complete = true;
    if (leading) {
      chips = lf->chips;
      complete = lf->complete;
    }
    if (leading && !own && !partial) {
      int64_t first = chip;
      if (first < 0) first = std::llround(static_cast<double>(t - lf->lead_fs) / (kChipCycles * cycle_fs_));
      const auto offset = static_cast<size_t>(std::max<int64_t>(first, 0));
      auto tail = std::make_shared<std::vector<uint8_t>>();
      if (offset < lf->chips->size()) {
        tail->assign(lf->chips->begin() + static_cast<std::ptrdiff_t>(offset), lf->chips->end());
      }
      if (!lf->complete) lf->fragments.emplace_back(std::max(offset, lf->chips->size()), tail);
      chips = tail;
    }

    const bool drop = leading && lf->plan.drop_tdc;
    if (!drop) fe.tdc.push_back({m + 2, code});
    if (leading && own && !partial && !drop && rst_) {
      lf->stamped = true;
      lf->ts_fine = ((m - origin_) << fine_w) + code;
      lf->ts_edge = m + 1;
      lf->ts_epoch = epoch_;
    }
    if (leading && rst_ && fe.feeds_model) {
      RxFrame rx;
      rx.lead_cycle = m - origin_;
      rx.tdc_code = drop ? -1 : static_cast<int>(code);
      rx.chips = chips;
      rx.complete = complete;
      rx.partial = partial;
      model->frame(rx);
    }
  };

  // Front end wakes on a high line, inside the chip that the last line transition began
  auto wake_high = [&] {
    int chip = fe.raw_frame >= 0 ? fe.raw_chip : -1;
    const double into = static_cast<double>(fe.on_fs - fe.raw_fs) / (kChipCycles * cycle_fs_);
    if (chip >= 0) chip += static_cast<int>(std::llround(into));
    deliver(fe.on_fs, true, fe.raw_frame, chip);
  };

  if (fe.on_fs < 0 && fe.level) deliver(t_lo, false, -1, -1);
  bool on_handled = !(fe.on_fs >= t_lo && fe.on_fs < t_hi);
  auto& trs = fe.line->transitions;
  while (!trs.empty() && trs.front().t < t_hi) {
    const Transition tr = trs.front();
    trs.pop_front();
    if (!on_handled && tr.t >= fe.on_fs) {
      on_handled = true;
      if (fe.raw && !fe.level) wake_high();
    }
    fe.raw = tr.level;
    fe.raw_fs = tr.t;
    fe.raw_frame = tr.frame;
    fe.raw_chip = tr.chip;
    const int64_t t = std::max(tr.t, t_lo);
    if (fe.on_fs >= 0 && t >= fe.on_fs && tr.level != fe.level) deliver(t, tr.level, tr.frame, tr.chip);
  }
  if (!on_handled && fe.raw && !fe.level) wake_high();
}

// =============================================================================
// Line outputs onto a link, with the frames they carry
// =============================================================================

void Dut::transmit(TxPort& port, bool out) {
  if (!port.line) return;
  const int64_t m = edge_;
  Line& line = *port.line;

  // New frame on a rising edge after idle line
  if (out && !port.level && port.frame < 0 && port.low_cycles >= 12) {
    LinkFrame lf;
    lf.index = port.frames_sent++;
    lf.complete = false;
    lf.launched = rst_;
    lf.launch_fine = (m - origin_) << fine_w;
    lf.launch_epoch = epoch_;
    port.frame = static_cast<int>(line.frames.size());
    port.lead_edge = m;
    port.chips_expected = 0;
    line.frames.push_back(lf);
  }

  // Transition at the far end of the link
  if (out != port.level) {
    Transition tr;
    tr.t = std::llround(static_cast<double>(edge_fs(m)) + port.delay_fs + port.jitter_fs * port.gauss(port.rng));
    if (!line.transitions.empty() && tr.t <= line.transitions.back().t) tr.t = line.transitions.back().t + 1;
    tr.level = out;
    tr.frame = port.frame;
    if (port.frame >= 0) tr.chip = static_cast<int>((m - port.lead_edge) / kChipCycles);
    line.transitions.push_back(tr);
    if (port.frame >= 0) {
      LinkFrame& lf = line.frames[static_cast<size_t>(port.frame)];
      if (m == port.lead_edge) lf.lead_fs = tr.t;
      lf.end_fs = tr.t;
    }
    port.level = out;
  }

  // Chips sampled in mid-chip
  if (port.frame >= 0) {
    LinkFrame& lf = line.frames[static_cast<size_t>(port.frame)];
    const int64_t k = m - port.lead_edge;
    if (k % kChipCycles == kChipCycles / 2) {
      lf.chips->push_back(out ? 1 : 0);
      const size_t chip = lf.chips->size() - 1;
      for (auto& fragment : lf.fragments) {
        if (chip >= fragment.first) fragment.second->push_back(out ? 1 : 0);
      }
      if (lf.chips->size() == 12) {
        const unsigned type = ((*lf.chips)[8] << 1) | (*lf.chips)[10];
        port.chips_expected = 2 * frame_length(type);
        if (!port.chips_expected) port.chips_expected = 12;
      }
      if (port.chips_expected && lf.chips->size() >= port.chips_expected) {
        lf.complete = true;
        port.frame = -1;
      }
    }
  }
  port.low_cycles = out ? 0 : port.low_cycles + 1;
}

// =============================================================================
// Delay-line cells
// =============================================================================

void Dut::sample_delay_line() {
  const int64_t m = edge_;
  const double t = static_cast<double>(edge_fs(m));
  for (unsigned l = 0; l < nleg; ++l) {
    if (!((prev_strobe_ >> l) & 1u)) continue;
    const bool lvl = (prev_level_ >> l) & 1u;
    if (lvl == leg_on[l]) continue;
    GateEdge g;
    g.edge = m;
    g.fine = prev_fine_[l];
    g.fine_t = ((m - origin_) << fine_w) + g.fine;
    g.t_fs = t + g.fine * fine_fs();
    g.level = lvl;
    g.epoch = epoch_;
    legs[l].push_back(g);
    leg_on[l] = lvl;
  }
}

// =============================================================================
// Ports
// =============================================================================

void Dut::read_outputs() {
  rx_en = top_->up_rx_en_o;
  dn_rx_en = top_->dn_rx_en_o;
  irq = top_->irq_o;
  dn_tx = top_->dn_tx_o;
  up_tx = top_->up_tx_o;
  strobe = static_cast<uint32_t>(port_bits(top_->gate_strobe_o, 0, nleg));
  level = static_cast<uint32_t>(port_bits(top_->gate_level_o, 0, nleg));
  for (unsigned l = 0; l < nleg; ++l) {
    fine[l] = static_cast<unsigned>(port_bits(top_->gate_fine_o, l * fine_w, fine_w));
  }
  prev_strobe_ = strobe;
  prev_level_ = level;
  prev_fine_ = fine;
}

void Dut::check_reset_outputs() {
  const uint32_t all = (nleg >= 32) ? 0xFFFFFFFFu : ((1u << nleg) - 1);
  bool fine_zero = true;
  for (unsigned f : fine) fine_zero = fine_zero && f == 0;
  const bool ok = top_->prdata_o == 0 && !top_->pready_o && !top_->pslverr_o && !top_->irq_o &&
                  !top_->s_axis_tready_o && !top_->up_rx_en_o && !top_->dn_rx_en_o && !top_->up_tx_o &&
                  !top_->dn_tx_o && strobe == all && level == 0 && fine_zero;
  if (!ok) {
    ++reset_value_errors;
    if (reset_value_errors <= 3) {
      report.fail("%s: outputs in reset differ at edge %lld (pready %d tready %d rx_en %d strobe %x level %x)",
                  name.c_str(), static_cast<long long>(edge_), top_->pready_o, top_->s_axis_tready_o,
                  top_->up_rx_en_o, strobe, level);
    }
  }
}

void Dut::drive_inputs() {
  const int64_t m = edge_;

  // Synchronous reset release
  if (release_pending_) {
    release_pending_ = false;
    rst_ = true;
    top_->rst_ni = 1;
    origin_ = m;
    ++epoch_;
    model->reset();
    up_fe_.tdc.clear();
    dn_fe_.tdc.clear();
  }

  // APB
  top_->psel_i = 0;
  top_->penable_i = 0;
  if (apb_cur_) {
    apb_phase_ = 2;
  } else if (!apb_queue_.empty()) {
    apb_cur_ = apb_queue_.front();
    apb_queue_.pop_front();
    apb_phase_ = 1;
  }
  if (apb_cur_) {
    top_->psel_i = 1;
    top_->penable_i = apb_phase_ == 2;
    top_->pwrite_i = apb_cur_->write;
    top_->paddr_i = apb_cur_->addr & 0xFFF;
    top_->pwdata_i = apb_cur_->write ? apb_cur_->data : 0;
    top_->pstrb_i = apb_cur_->write ? apb_cur_->strb : 0;
    top_->pprot_i = static_cast<uint8_t>(rng_() & 7);
  }

  // Stream
  top_->s_axis_tvalid_i = !beats_.empty();
  if (!beats_.empty()) {
    top_->s_axis_tdata_i = (beats_.front().index << 16) | (beats_.front().duty & 0xFFFF);
  }

  // TDC reports
  auto tdc_report = [m](FrontEnd& fe, unsigned& code) {
    while (!fe.tdc.empty() && fe.tdc.front().first < m) fe.tdc.pop_front();
    if (fe.tdc.empty() || fe.tdc.front().first != m) return false;
    code = fe.tdc.front().second;
    fe.tdc.pop_front();
    return true;
  };
  unsigned code = 0;
  top_->up_tdc_valid_i = tdc_report(up_fe_, code);
  if (top_->up_tdc_valid_i) top_->up_tdc_code_i = static_cast<uint8_t>(code);
  top_->dn_tdc_valid_i = tdc_report(dn_fe_, code);
  if (top_->dn_tdc_valid_i) top_->dn_tdc_code_i = static_cast<uint8_t>(code);

  top_->eval();

  // Handshakes that complete at the end of this cycle
  if (apb_cur_ && apb_phase_ == 2 && top_->pready_o) {
    apb_cur_->rdata = top_->prdata_o;
    apb_cur_->slverr = top_->pslverr_o;
    apb_cur_->cycle = m - origin_;
    apb_cur_->done = true;
    if (apb_cur_->write && rst_) model->apb_write(m - origin_, apb_cur_->addr, apb_cur_->data, apb_cur_->strb);
    apb_cur_.reset();
    apb_phase_ = 0;
  }
  if (top_->s_axis_tvalid_i && top_->s_axis_tready_o) {
    if (rst_) model->axis_beat(m - origin_, beats_.front().index, beats_.front().duty);
    beats_.pop_front();
  }
}

void Dut::process_edge() {
  const int64_t m = edge_;
  const int64_t t = edge_fs(m);

  // Asynchronous inputs at the edge
  up_fe_.line = up_line;
  up_fe_.feeds_model = true;
  dn_fe_.line = dn_line;
  classify_line(up_fe_, rx_en);
  classify_line(dn_fe_, dn_rx_en);
  for (FrontEnd* fe : {&up_fe_, &dn_fe_}) {
    while (!fe->seen.empty() && fe->seen.front().first <= m) {
      fe->sampled = fe->seen.front().second;
      fe->seen.pop_front();
    }
  }
  top_->up_rx_i = up_fe_.sampled;
  top_->dn_rx_i = dn_fe_.sampled;
  for (auto it = fault_plan_.begin(); it != fault_plan_.end();) {
    if (it->t <= t) {
      const uint32_t bit = 1u << it->phase;
      if (rst_ && it->level != (((fault_level_ >> it->phase) & 1u) != 0)) {
        model->fault_input(m - 1 - origin_, it->phase, it->level);
      }
      fault_level_ = it->level ? (fault_level_ | bit) : (fault_level_ & ~bit);
      it = fault_plan_.erase(it);
    } else {
      ++it;
    }
  }
  top_->fault_i = static_cast<uint8_t>(fault_level_);

  // Delay line samples the previous cycle
  sample_delay_line();

  // Rising edge
  top_->clk_i = 1;
  top_->eval();
  drive_inputs();
  read_outputs();

  if (up_tx_port) transmit(*up_tx_port, up_tx);
  if (dn_tx_port) transmit(*dn_tx_port, dn_tx);

  if (!rst_ || m == origin_) check_reset_outputs();
  if (rst_) {
    ++counted_cycles;
    if (rx_en) ++rx_en_cycles;
    if (dn_rx_en) ++dn_rx_en_cycles;
    count_gates();
    model->advance(m - origin_);
  }
  for (auto& fn : per_cycle) fn(*this);

  // Falling edge
  top_->clk_i = 0;
  top_->eval();
  ++edge_;
}

// =============================================================================
// Environment
// =============================================================================

Env::Env(uint64_t seed_in) : rng(seed_in), seed(seed_in) {
  context_ = new VerilatedContext;
  const std::string seed_arg = "+verilator+seed+" + std::to_string(static_cast<unsigned>(seed_in % 100000 + 1));
  const char* args[] = {"Vsys", "+verilator+rand+reset+2", seed_arg.c_str()};
  context_->commandArgs(3, args);
  context_->fatalOnError(true);

  // Assertion failures are counted and the run goes on, so every test reports its figures
  context_->errorLimit(1000000);
}

unsigned Env::assertion_failures() const { return static_cast<unsigned>(context_->errorCount()); }

Env::~Env() {
  // Coverage written by one model's final block reads every model of the
  // context, so every model finishes before the first one is deleted
  for (auto& d : duts) d->finish();
  duts.clear();
  delete context_;
}

Dut& Env::add_dut(double ppm, double t0_ns) {
  const std::string name = "dut" + std::to_string(duts.size());
  duts.push_back(std::make_unique<Dut>(context_, name, ppm, static_cast<int64_t>(t0_ns * 1e6), rng()));
  return *duts.back();
}

Master& Env::add_master(double ppm, double period_cycles, unsigned m, double t0_ns) {
  masters.push_back(std::make_unique<Master>(ppm, period_cycles, m, static_cast<int64_t>(t0_ns * 1e6)));
  return *masters.back();
}

MasterLink& Env::connect(Master& master, Dut& dut, double delay_ns, double jitter_ps) {
  links.push_back(std::make_unique<MasterLink>(master, delay_ns * 1e6, jitter_ps * 1e3, rng()));
  dut.up_line = &links.back()->line;
  return *links.back();
}

void Env::chain(Dut& up, Dut& dn, double delay_ns, double jitter_ps) {
  lines.push_back(std::make_unique<Line>());
  Line* down = lines.back().get();
  lines.push_back(std::make_unique<Line>());
  Line* back = lines.back().get();
  for (int i = 0; i < 2; ++i) {
    ports.push_back(std::make_unique<TxPort>());
    TxPort& p = *ports.back();
    p.line = i == 0 ? down : back;
    p.delay_fs = delay_ns * 1e6;
    p.jitter_fs = jitter_ps * 1e3;
    p.rng.seed(rng());
  }
  up.dn_tx_port = ports[ports.size() - 2].get();
  dn.up_tx_port = ports.back().get();
  dn.up_line = down;
  up.dn_line = back;
}

void Env::step() {
  Dut* next = nullptr;
  for (auto& d : duts) {
    if (!next || d->next_edge_fs() < next->next_edge_fs()) next = d.get();
  }
  if (!next) return;
  const int64_t t = next->next_edge_fs();
  for (auto& l : links) {
    if (l->line.generated_until < t) l->generate_until(t + 20000000);
  }
  now_ = t;
  context_->time(static_cast<uint64_t>(t / 1000));
  next->process_edge();
  if (context_->errorCount() > 20 && context_->assertOn()) {
    std::printf("  more than 20 assertion failures: assertions are switched off for the rest of the run\n");
    context_->assertOn(false);
  }
}

void Env::run_fs(int64_t duration_fs) {
  const int64_t end = now_ + duration_fs;
  while (now_ < end) step();
}

void Env::run_cycles(Dut& dut, int64_t cycles) {
  const int64_t end = dut.edge_index() + cycles;
  while (dut.edge_index() < end) step();
}

bool Env::run_until(const std::function<bool()>& done, int64_t limit_fs) {
  const int64_t end = now_ + limit_fs;
  while (!done()) {
    if (now_ > end) return false;
    step();
  }
  return true;
}

uint32_t Env::read(Dut& dut, uint32_t addr, bool* slverr) {
  auto op = dut.apb(false, addr);
  if (!run_until([&] { return op->done; }, 10 * kUs)) report.fail("%s: APB read 0x%03x hangs", dut.name.c_str(), addr);
  if (slverr) *slverr = op->slverr;
  return op->rdata;
}

void Env::write(Dut& dut, uint32_t addr, uint32_t data, unsigned strb, bool* slverr) {
  auto op = dut.apb(true, addr, data, strb);
  if (!run_until([&] { return op->done; }, 10 * kUs)) report.fail("%s: APB write 0x%03x hangs", dut.name.c_str(), addr);
  if (slverr) *slverr = op->slverr;
}

void Env::reset(Dut& dut, unsigned cycles) {
  dut.assert_reset();
  run_cycles(dut, cycles);
  dut.release_reset();
  run_cycles(dut, 3);
}

void Env::enable(Dut& dut, bool gates) { write(dut, reg::kCtrl, 1u | (gates ? 2u : 0u)); }

unsigned Env::check_registers(Dut& dut, const char* where, bool verbose) {
  static const std::pair<uint32_t, const char*> regs[] = {
      {reg::kId, "ID"},           {reg::kStatus, "STATUS"},       {reg::kCmdStatus, "CMD_STATUS"},
      {reg::kPhaseErr, "PHASE_ERR"}, {reg::kInteg, "INTEG"},      {reg::kFreqEst, "FREQ_EST"},
      {reg::kArrival, "ARRIVAL"}, {reg::kPeriodInt, "PERIOD_INT"}, {reg::kPeriodFrac, "PERIOD_FRAC"},
      {reg::kMissCnt, "MISS_CNT"}, {reg::kCrcCnt, "CRC_CNT"},     {reg::kCodeCnt, "CODE_CNT"},
      {reg::kWinRejCnt, "WINREJ_CNT"}, {reg::kSeqJumpCnt, "SEQJUMP_CNT"}, {reg::kTdcMissCnt, "TDCMISS_CNT"},
      {reg::kCapTs, "CAP_TS"},    {reg::kCapSeq, "CAP_SEQ"},      {reg::kCapErr, "CAP_ERR"},
      {reg::kEvent, "EVENT"},     {reg::kPhaseStatus, "PHASE_STATUS"}, {reg::kFault, "FAULT"}};
  unsigned bad = 0;
  for (const auto& r : regs) {
    const uint32_t got = read(dut, r.first);
    uint32_t want = 0, mask = 0;
    dut.model->expected_read(r.first, want, mask);
    // Hop calibration runs are not modelled; the chain test checks them
    if (r.first == reg::kEvent) mask &= ~((1u << kEvCmdApply) | (1u << kEvCalDone) | (1u << kEvCalFail));
    if ((got ^ want) & mask) {
      ++bad;
      if (verbose) {
        report.fail("%s %s: %s reads 0x%08x, model 0x%08x (mask 0x%08x)", dut.name.c_str(), where, r.second, got,
                    want, mask);
      }
    }
  }
  return bad;
}

// =============================================================================
// Hop calibration against the link
// =============================================================================

namespace {

// y in force at a cycle, and the true offset of a module's clock from the master, both in 2^-28
int32_t y_at(const Dut& d, int64_t cycle) {
  int32_t y = 0;
  for (const auto& e : d.model->y_log()) {
    if (e.first > cycle) break;
    y = e.second;
  }
  return y;
}

double true_offset(const Dut& d, const Master& master) { return (master.cycle_fs() / d.cycle_fs() - 1.0) * 268435456.0; }

// Physical time of a launch edge
double launch_fs(const Dut& d, int64_t launch_fine) {
  return static_cast<double>(d.edge_fs(d.origin() + (launch_fine >> d.fine_w)));
}

}  // namespace

HopTruth hop_truth(const Dut& up, const Dut& dn, const Master& master, double delay_fs, uint32_t hop_read,
                   int64_t from_fs, unsigned log2, uint32_t timeout) {
  HopTruth h;
  const unsigned fw = up.fine_w;
  const Line& down = *up.dn_tx_port->line;
  const Line& back = *dn.up_tx_port->line;
  const unsigned n = 1u << log2;
  const double y_scale = 268435456.0;
  double jitter = 0, rtt = 0, turn_err = 0;
  int64_t last_t4 = 0;
  for (const LinkFrame& req : down.frames) {
    if (h.exchanges == n) break;
    if (!req.launched || !req.complete || !req.stamped || req.lead_fs < from_fs || req.launch_epoch != up.epoch()) {
      continue;
    }
    const Decoded q = decode_chips(*req.chips, true, false);
    if (q.cls != kRxOk || q.frame.type != kCalReq) continue;
    for (const LinkFrame& resp : back.frames) {
      if (!resp.launched || !resp.complete || resp.lead_fs < req.lead_fs) continue;
      const Decoded r = decode_chips(*resp.chips, true, false);
      if (r.cls != kRxOk || r.frame.type != kCalResp || r.frame.seq != q.frame.seq) continue;
      if (!resp.stamped || resp.ts_epoch != up.epoch() || !r.frame.corr_valid) break;
      if ((resp.ts_fine >> fw) + kCalRespBits * kBitCycles > (req.launch_fine >> fw) + timeout) break;

      // Good exchange: edge jitter on both links and the turnaround's conversion error
      const double t1 = launch_fs(up, req.launch_fine);
      const double t3 = launch_fs(dn, resp.launch_fine);
      jitter += (static_cast<double>(req.lead_fs) - t1 - delay_fs) + (static_cast<double>(resp.lead_fs) - t3 - delay_fs);
      rtt += static_cast<double>(resp.lead_fs) - t1;
      const double turn = t3 - static_cast<double>(req.lead_fs);
      const int32_t y_rsp = y_at(dn, (resp.launch_fine >> fw) - 21);
      turn_err += turn * (y_rsp - true_offset(dn, master)) / y_scale;
      last_t4 = resp.ts_fine;
      ++h.exchanges;
      break;
    }
  }

  // Every calibration leading edge on both lines, used or not
  double line = 0;
  for (const LinkFrame& lf : down.frames) {
    if (!lf.launched || !lf.complete || lf.lead_fs < from_fs || lf.launch_epoch != up.epoch()) continue;
    const Decoded q = decode_chips(*lf.chips, true, false);
    if (q.cls != kRxOk || q.frame.type != kCalReq) continue;
    line += static_cast<double>(lf.lead_fs) - launch_fs(up, lf.launch_fine) - delay_fs;
    ++h.line_edges;
  }
  for (const LinkFrame& lf : back.frames) {
    if (!lf.launched || !lf.complete || lf.lead_fs < from_fs || lf.launch_epoch != dn.epoch()) continue;
    const Decoded r = decode_chips(*lf.chips, true, false);
    if (r.cls != kRxOk || r.frame.type != kCalResp) continue;
    line += static_cast<double>(lf.lead_fs) - launch_fs(dn, lf.launch_fine) - delay_fs;
    ++h.line_edges;
  }
  if (h.line_edges) h.line_jitter_ps = line / h.line_edges / 1e3;
  if (h.exchanges == 0) return h;
  const double y_req = y_at(up, (last_t4 >> fw) + kCalRespBits * kBitCycles);
  const double dy_req = y_req - true_offset(up, master);
  const double k = 2.0 * h.exchanges * 1e3;
  h.error_ps = (hop_read * master.cycle_fs() / 128.0 - delay_fs) / 1e3;
  h.jitter_ps = jitter / k;
  h.freq_req_ps = -rtt * dy_req / y_scale / k;
  h.freq_rsp_ps = turn_err / k;
  h.residual_ps = h.error_ps - h.jitter_ps - h.freq_req_ps - h.freq_rsp_ps;
  h.y_req_ppm = dy_req / y_scale * 1e6;
  return h;
}

void report_hops(const char* prefix, const std::vector<HopTruth>& hops) {
  char name[64];
  double sum = 0, sum2 = 0, res = 0, res2 = 0;
  for (size_t i = 0; i < hops.size(); ++i) {
    const HopTruth& h = hops[i];
    report.info("%s hop %zu: error %.1f ps = jitter %.1f + requester y %.1f (y off by %.2f ppm) + responder y %.1f + "
                "residual %.1f, over %u exchanges; mean jitter of all %u calibration edges %.1f",
                prefix, i + 1, h.error_ps, h.jitter_ps, h.freq_req_ps, h.y_req_ppm, h.freq_rsp_ps, h.residual_ps,
                h.exchanges, h.line_edges, h.line_jitter_ps);
    std::snprintf(name, sizeof(name), "%s_hop_residual_ps_%zu", prefix, i + 1);
    report.figure(name, h.residual_ps, "ps");
    sum += h.error_ps;
    sum2 += h.error_ps * h.error_ps;
    res += h.residual_ps;
    res2 += h.residual_ps * h.residual_ps;
  }
  const double n = static_cast<double>(std::max<size_t>(1, hops.size()));
  auto spread = [n](double s, double s2) { return std::sqrt(std::max(0.0, s2 / n - (s / n) * (s / n))); };
  std::snprintf(name, sizeof(name), "%s_hop_error_mean", prefix);
  report.figure(name, sum / n, "ps");
  std::snprintf(name, sizeof(name), "%s_hop_error_spread", prefix);
  report.figure(name, spread(sum, sum2), "ps RMS about the mean");
  std::snprintf(name, sizeof(name), "%s_hop_residual_mean", prefix);
  report.figure(name, res / n, "ps");
  std::snprintf(name, sizeof(name), "%s_hop_residual_spread", prefix);
  report.figure(name, spread(res, res2), "ps RMS about the mean");
}

// =============================================================================
// Register checks after every window outcome
// =============================================================================

namespace {
constexpr int64_t kQuietCycles = 160;
}

WindowChecker::WindowChecker(Env& env, const std::vector<Dut*>& duts, int64_t late_cycles)
    : env_(env), late_cycles_(late_cycles) {
  for (Dut* d : duts) {
    Watch w;
    w.dut = d;
    w.windows = d->model->windows().size();
    w.updates = d->model->updates().size();
    w.state = d->model->state();
    watch_.push_back(w);
  }
}

// Notes new outcomes and says whether a check is due
bool WindowChecker::poll() {
  bool due = false;
  for (Watch& w : watch_) {
    const BlockModel& m = *w.dut->model;
    if (m.windows().size() != w.windows || m.updates().size() != w.updates || m.state() != w.state) {
      w.windows = m.windows().size();
      w.updates = m.updates().size();
      w.state = m.state();
      w.quiet = w.dut->edge_index() + kQuietCycles;
      w.late = late_cycles_ > 0 ? w.dut->edge_index() + late_cycles_ : -1;
    }
    const int64_t edge = w.dut->edge_index();
    if ((w.quiet >= 0 && edge >= w.quiet) || (w.late >= 0 && edge >= w.late)) due = true;
  }
  return due;
}

void WindowChecker::check(Watch& w, size_t i) {
  Dut& d = *w.dut;
  ++checks;
  if (env_.check_registers(d, w.quiet >= 0 ? "after window" : "periods after window")) {
    ++mismatches;
    const BlockModel& m = *d.model;
    report.info("%s model cycle %lld, state %s, windows %zu, updates %zu", d.name.c_str(),
                static_cast<long long>(d.coarse()), state_name(m.state()), m.windows().size(), m.updates().size());
    if (!m.windows().empty()) {
      const WindowRecord& r = m.windows().back();
      report.info("  last window seq %u outcome %d at cycle %lld, Zf %lld, pred %lld", r.seq, r.outcome,
                  static_cast<long long>(r.outcome_cycle), static_cast<long long>(r.zf),
                  static_cast<long long>(r.pred));
    }
    if (on_mismatch) on_mismatch(i);
  }
  const uint32_t ev = env_.read(d, reg::kEvent);
  w.events |= ev;
  if (ev) env_.write(d, reg::kEvent, ev);
}

bool WindowChecker::run_until(const std::function<bool()>& done, int64_t limit_fs) {
  const int64_t end = env_.now_fs() + limit_fs;
  while (true) {
    poll();
    for (size_t i = 0; i < watch_.size(); ++i) {
      Watch& w = watch_[i];
      const int64_t edge = w.dut->edge_index();
      if (w.quiet >= 0 && edge >= w.quiet) {
        check(w, i);
        w.quiet = -1;
      } else if (w.late >= 0 && edge >= w.late) {
        check(w, i);
        w.late = -1;
      }
    }
    if (done()) return true;
    if (env_.now_fs() > end) return false;
    env_.run_until([&] { return done() || poll() || env_.now_fs() > end; }, end - env_.now_fs() + 1);
  }
}

void WindowChecker::run_fs(int64_t duration_fs) {
  const int64_t end = env_.now_fs() + duration_fs;
  run_until([&] { return env_.now_fs() >= end; }, duration_fs + 1);
}

}  // namespace vp
