// =============================================================================
// tests_period.cpp : period word status against the staged word
// =============================================================================
#include <cstdio>
#include <vector>

#include "testbench.h"

namespace vp {

namespace {

constexpr uint32_t kFracMask = 0xFFFFFF;

struct Named {
  uint32_t addr;
  const char* name;
};

// Every register of the map
const Named kMap[] = {
    {reg::kId, "ID"},                 {reg::kCtrl, "CTRL"},           {reg::kStatus, "STATUS"},
    {reg::kCmdStatus, "CMD_STATUS"},  {reg::kPNomFrac, "P_NOM_FRAC"}, {reg::kPNomInt, "P_NOM_INT"},
    {reg::kFrame, "FRAME"},           {reg::kWin, "WIN"},             {reg::kWinGrow, "WIN_GROW"},
    {reg::kGuard, "GUARD"},           {reg::kHoldover, "HOLDOVER"},   {reg::kLock, "LOCK"},
    {reg::kKpAcq, "KP_ACQ"},          {reg::kKiAcq, "KI_ACQ"},        {reg::kKpTrk, "KP_TRK"},
    {reg::kKiTrk, "KI_TRK"},          {reg::kIMax, "I_MAX"},          {reg::kRecip, "RECIP"},
    {reg::kPhaseCfg, "PHASE_CFG"},    {reg::kDeadtime, "DEADTIME"},   {reg::kMinPulse, "MIN_PULSE"},
    {reg::kCalCtrl, "CAL_CTRL"},      {reg::kHopDefault, "HOP_DEFAULT"}, {reg::kHopDelay, "HOP_DELAY"},
    {reg::kPhaseErr, "PHASE_ERR"},    {reg::kPeriodInt, "PERIOD_INT"}, {reg::kPeriodFrac, "PERIOD_FRAC"},
    {reg::kInteg, "INTEG"},           {reg::kFreqEst, "FREQ_EST"},    {reg::kArrival, "ARRIVAL"},
    {reg::kPhaseStatus, "PHASE_STATUS"}, {reg::kFault, "FAULT"},      {reg::kMissCnt, "MISS_CNT"},
    {reg::kCrcCnt, "CRC_CNT"},        {reg::kCodeCnt, "CODE_CNT"},    {reg::kWinRejCnt, "WINREJ_CNT"},
    {reg::kSeqJumpCnt, "SEQJUMP_CNT"}, {reg::kTdcMissCnt, "TDCMISS_CNT"}, {reg::kCapTs, "CAP_TS"},
    {reg::kCapSeq, "CAP_SEQ"},        {reg::kCapErr, "CAP_ERR"},      {reg::kEvent, "EVENT"},
    {reg::kEventEn, "EVENT_EN"},      {reg::kVersion, "VERSION"}};

// Reset, then one read whose setup phase is cycle setup after the release
// (section 14), with the model's reset value
TimedAccess read_after_reset(Env& env, Dut& d, uint32_t addr, int64_t setup) {
  d.assert_reset();
  env.run_cycles(d, 6);
  d.release_reset();
  env.run_cycles(d, setup);
  TimedAccess a;
  a.cycle = setup + 1;
  a.addr = addr;
  a.op = d.apb(false, addr);
  env.run_until([&] { return a.op->done; }, 10 * kUs);
  d.model->expected_read(addr, a.want, a.mask);
  a.predicted = true;
  return a;
}

// PERIOD_INT and PERIOD_FRAC in the first accesses after a reset in the
// middle of traffic, against P_NOM and its zero fraction
void first_reads(Env& env, Bench& b, const char* where) {
  Dut& d = *b.dut;
  const uint32_t p_nom = 480u << d.fine_w;
  const TimedAccess first = read_after_reset(env, d, reg::kPeriodInt, 0);
  const uint32_t frac_read = env.read(d, reg::kPeriodFrac);
  CHECK(first.on_time(), "%s: first read after reset completed in cycle %lld, cycle 1 planned", where,
        static_cast<long long>(first.op->cycle));
  CHECK(first.op->rdata == p_nom, "%s: PERIOD_INT reads 0x%08x in the access whose setup phase is the first cycle "
        "after reset, P_NOM 0x%08x expected", where, first.op->rdata, p_nom);
  CHECK(frac_read == 0, "%s: PERIOD_FRAC reads 0x%08x in the second access after reset, 0 expected", where,
        frac_read);
  b.program();
}

// Reads of one plan against the model, each inside its own tolerance
unsigned check_plan(const std::vector<TimedAccess*>& reads, const char* what, int64_t from, uint64_t old_word,
                    uint64_t new_word, int64_t sure_from) {
  unsigned bad = 0;
  for (const TimedAccess* a : reads) {
    const bool whole = a->addr == reg::kPeriodInt;
    const char* name = whole ? "PERIOD_INT" : "PERIOD_FRAC";
    const long long rel = static_cast<long long>(a->cycle - from);
    if (!a->on_time()) {
      ++bad;
      report.fail("%s: read of %s planned for cycle %+lld went in cycle %lld", what, name, rel,
                  static_cast<long long>(a->op ? a->op->cycle - from : -1));
      continue;
    }
    const uint64_t word = a->cycle >= sure_from ? new_word : old_word;
    const uint32_t want = static_cast<uint32_t>(whole ? word >> 24 : word & kFracMask);
    if (((a->op->rdata ^ a->want) & a->mask) || (a->mask == 0xFFFFFFFF && a->op->rdata != want)) {
      ++bad;
      report.fail("%s: %s reads 0x%08x in cycle %+lld, the staged word gives 0x%08x (model 0x%08x, mask 0x%08x)",
                  what, name, a->op->rdata, rel, want, a->want, a->mask);
    }
  }
  return bad;
}

// =============================================================================
// PERIOD_INT and PERIOD_FRAC show the staged word (sections 6.1, 7.1, 13.2, 14)
// =============================================================================

// The two registers hold the period word last staged: P_NOM after reset and
// in OFF, P_NOM from cycle a + 2 of a write in cycle a that clears CTRL.EN,
// and the servo's word from the cycle after the one at whose end it is
// written. The first access after every reset reads P_NOM, also after a
// reset in the middle of traffic.
void period_word_status(Env& env) {
  Scenario s;
  Bench b(env, s);
  b.create();
  Dut& d = *b.dut;
  const unsigned fw = d.fine_w;
  const uint32_t p_nom = 480u << fw;
  const uint64_t p_nom_word = uint64_t{p_nom} << 24;

  // Every register in the first access after reset, and PERIOD_INT in the next ones
  unsigned reset_bad = 0;
  for (const Named& r : kMap) {
    const TimedAccess a = read_after_reset(env, d, r.addr, 0);
    if (!a.on_time() || ((a.op->rdata ^ a.want) & a.mask)) {
      ++reset_bad;
      report.fail("%s reads 0x%08x in cycle %lld after reset, its reset value is 0x%08x (mask 0x%08x)", r.name,
                  a.op->rdata, static_cast<long long>(a.op->cycle), a.want, a.mask);
    }
  }
  for (int64_t setup = 0; setup < 4; ++setup) {
    const TimedAccess a = read_after_reset(env, d, reg::kPeriodInt, setup);
    CHECK(a.on_time() && a.op->rdata == p_nom,
          "PERIOD_INT reads 0x%08x in an access whose setup phase is cycle %lld after reset, P_NOM 0x%08x expected",
          a.op->rdata, static_cast<long long>(setup), p_nom);
  }
  report.figure("period_reset_reads_bad", reset_bad, "registers");
  b.program();

  // A P_NOM write in OFF is the staged word from the next cycle on
  const uint32_t frac = 0x5A5A5A;
  const uint32_t p_new = 431u << fw;
  env.write(d, reg::kPNomFrac, frac);
  auto w = d.apb(true, reg::kPNomInt, p_new);
  auto int_read = d.apb(false, reg::kPeriodInt);
  auto frac_read = d.apb(false, reg::kPeriodFrac);
  env.run_until([&] { return frac_read->done; }, 10 * kUs);
  const int64_t a = w->cycle;
  CHECK(int_read->cycle == a + 2 && int_read->rdata == p_new,
        "OFF: PERIOD_INT reads 0x%08x in cycle a + %lld of a P_NOM_INT write in cycle a, 0x%08x expected",
        int_read->rdata, static_cast<long long>(int_read->cycle - a), p_new);
  CHECK(frac_read->rdata == frac, "OFF: PERIOD_FRAC reads 0x%06x in cycle a + %lld of the P_NOM write, 0x%06x "
        "expected", frac_read->rdata, static_cast<long long>(frac_read->cycle - a), frac);
  env.run_cycles(d, 5);
  const uint32_t int_later = env.read(d, reg::kPeriodInt);
  CHECK(int_later == p_new, "OFF: PERIOD_INT reads 0x%08x some cycles after the P_NOM write, 0x%08x expected",
        int_later, p_new);
  env.write(d, reg::kPNomFrac, 0);
  env.write(d, reg::kPNomInt, p_nom);
  const uint32_t int_back = env.read(d, reg::kPeriodInt);
  CHECK(int_back == p_nom, "OFF: PERIOD_INT reads 0x%08x after P_NOM is written back, 0x%08x expected", int_back,
        p_nom);

  // One whole frame at the restored P_NOM before enabling (section 5.2)
  env.run_cycles(d, static_cast<int64_t>((s.m + 1) * s.period_cycles));

  // Frequency step: the word written at the end of D + 17, D = R + 3.
  // The model's report R_m lies within one cycle of R.
  AccessPlan plan(d);
  std::vector<TimedAccess*> step_reads;
  int64_t r_m = -1;
  d.per_cycle.push_back([&](Dut& x) {
    if (r_m >= 0 || !x.model->freq_settled()) return;
    r_m = x.coarse() + 1;
    for (int64_t rel : {8, 14, 18, 23, 27, 31, 40, 56, 72, 100, 160, 240, 320, 400, 500}) {
      step_reads.push_back(&plan.at(r_m + rel, false, reg::kPeriodInt));
      step_reads.push_back(&plan.at(r_m + rel + 2, false, reg::kPeriodFrac));
    }
  });
  const uint32_t frac_before = env.read(d, reg::kPeriodFrac);
  const uint32_t int_before = env.read(d, reg::kPeriodInt);
  const uint64_t word_before = (uint64_t{int_before} << 24) | frac_before;
  CHECK(word_before == p_nom_word, "OFF: period word 0x%llx before enable, P_NOM 0x%llx expected",
        static_cast<unsigned long long>(word_before), static_cast<unsigned long long>(p_nom_word));
  b.enable();
  const bool stepped = env.run_until([&] { return r_m >= 0 && plan.done(); },
                                     static_cast<int64_t>(200 * b.period_fs()));
  CHECK(stepped, "no frequency step within 200 periods of enable");
  if (!stepped) return;
  uint64_t staged = 0;
  {
    uint32_t want_int = 0, want_frac = 0, mask = 0;
    d.model->expected_read(reg::kPeriodInt, want_int, mask);
    d.model->expected_read(reg::kPeriodFrac, want_frac, mask);
    staged = (uint64_t{want_int} << 24) | want_frac;
  }
  report.figure("period_step_word_int", static_cast<double>(staged >> 24), "fine steps");
  report.figure("period_step_word_frac", static_cast<double>(staged & kFracMask), "2^-24 fine steps");
  CHECK(staged != p_nom_word, "the frequency step leaves the period word at P_NOM, the test needs a frequency error");
  const int64_t sure_from = r_m + 1 + kDecideAfterReport + kWordFitStep + 1;
  const unsigned step_bad = check_plan(step_reads, "frequency step", r_m, p_nom_word, staged, sure_from);
  report.figure("period_step_reads_bad", step_bad, "reads");

  // Lock, then the registers after every window, P_NOM from a + 2 of clearing CTRL.EN
  CHECK(b.wait_lock(300) > 0, "no lock");
  b.run_frames(4);
  env.run_cycles(d, 100);
  auto clear = d.apb(true, reg::kCtrl, 0);
  auto int_off = d.apb(false, reg::kPeriodInt);
  auto frac_off = d.apb(false, reg::kPeriodFrac);
  env.run_until([&] { return frac_off->done; }, 10 * kUs);
  CHECK(int_off->cycle == clear->cycle + 2 && int_off->rdata == p_nom,
        "CTRL.EN cleared in cycle a: PERIOD_INT reads 0x%08x in cycle a + %lld, P_NOM 0x%08x expected", int_off->rdata,
        static_cast<long long>(int_off->cycle - clear->cycle), p_nom);
  CHECK(frac_off->rdata == 0, "CTRL.EN cleared in cycle a: PERIOD_FRAC reads 0x%06x in cycle a + %lld, 0 expected",
        frac_off->rdata, static_cast<long long>(frac_off->cycle - clear->cycle));

  // Resets in the middle of traffic: locked, in ACQUIRE after the step, in OFF after a P_NOM write
  b.enable();
  CHECK(b.wait_lock(300) > 0, "no lock after enable again");
  b.run_frames(1, false);
  first_reads(env, b, "reset while locked");
  b.enable();
  env.run_until([&] { return d.model->freq_settled(); }, static_cast<int64_t>(200 * b.period_fs()));
  env.run_cycles(d, 40);
  first_reads(env, b, "reset in ACQUIRE after the frequency step");
  env.write(d, reg::kPNomInt, p_new);
  env.run_cycles(d, 3 * static_cast<int64_t>(s.period_cycles));
  first_reads(env, b, "reset in OFF after a P_NOM write");
  d.per_cycle.clear();
}

Register r1("period_word_status", period_word_status);

}  // namespace

}  // namespace vp
