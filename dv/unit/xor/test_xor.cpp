#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vxor_unit_top.h"
#include "verilated.h"

#include "../../harness/tests/test_check.h"
#include "xor_models.h"

using rrm_dv::TestCount;
using xor_tb::AxiSlave;
using xor_tb::Beat;
using xor_tb::Memory;

namespace {

#ifdef XOR_CW_BITS
constexpr int kCwBits = XOR_CW_BITS;
#else
constexpr int kCwBits = 4096;
#endif
constexpr int kCwBytes = kCwBits / 8;
constexpr int kCwBeats = kCwBytes / 32;
constexpr int kCodewords = 4;
constexpr int kMembers = 16;
constexpr int kMemberFirst = 256;
constexpr int kGroups = 16;
constexpr int kDies = 128;

// ENCODINGS FROM THE SPECIFICATION
constexpr int kStartKind = 0;
constexpr int kAbortKind = 1;
constexpr int kEvGrant = 0;
constexpr int kEvDone = 1;
constexpr int kStOk = 0;
constexpr int kStUncorrectable = 1;
constexpr int kStAborted = 4;
constexpr int kStDeadline = 7;
constexpr int kStBusError = 8;
constexpr int kReqRead = 0;
constexpr int kReqAbort = 1;
constexpr int kTblDieGroup = 0x5600;
constexpr int kTblGroupMember = 0x5800;
constexpr int kXorId = 8;
constexpr int kClient0Id = 0;
constexpr uint64_t kScratch = 0x7000'0000'0040ull;  // 32-byte aligned, off any 4 KiB boundary

// Data of member die d's codeword, as its member job would deliver it.
Beat memberBeat(int die, int plane, int block, int wl, int pt, int cw, int beat) {
  uint64_t key = (uint64_t(die) << 48) ^ (uint64_t(plane) << 44) ^ (uint64_t(block) << 28) ^
                 (uint64_t(wl) << 16) ^ (uint64_t(pt) << 12) ^ (uint64_t(cw) << 8) ^ uint64_t(beat);
  return xor_tb::hashBeat(key);
}

struct Job {
  int ctx = 0;
  int gen = 0;
  int die = 0;
  int plane = 0;
  int block = 0;
  int wl = 0;
  int pt = 0;
  int mask = 0;
  uint64_t buf = 0;
  int bank = 0;
  uint32_t deadline = 0;  // the job's own deadline, sent in its descriptor
  int expect_status = kStOk;
  bool any_status = false;    // the abort raced the job's own end
  bool abort_sent = false;    // a second DONE may answer an abort that found no job
  std::set<int> expect_members;
  std::vector<Beat> before;  // buffer contents at START
  std::multiset<int> members_read;
  bool granted = false;
  bool done = false;
  int status = -1;
  int pass = -1;
  uint64_t start_cycle = 0;
  uint64_t abort_cycle = 0;
  uint64_t done_cycle = 0;
};

struct MemberCtx {
  bool live = false;
  int gen = 0;
  int die = 0;
  int plane = 0;
  int block = 0;
  int wl = 0;
  int pt = 0;
  int mask = 0;
  uint64_t buf = 0;
  bool hold = false;
  bool fail = false;
  bool queued = false;
  uint64_t due = 0;
  int status = kStOk;
};

struct Client0Read {
  uint64_t addr;
  int len;
  int beat;
};

class Bench {
 public:
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vxor_unit_top> top;
  TestCount tc;
  Memory mem;
  AxiSlave axi;
  std::mt19937_64 rng;
  uint64_t cycle = 0;

  // Stripe tables as firmware writes them
  int die_group[2][kDies];
  std::vector<int> group_members[2][kGroups];

  // Policy side
  std::map<int, Job> jobs;
  std::deque<std::array<uint64_t, 4>> xreq_queue;  // kind, ctx, status, unused
  std::deque<std::pair<int, uint32_t>> desc_queue;  // ctx, deadline
  double xev_ready_p = 0.7;
  int grants = 0;
  int dones = 0;

  // Member side
  MemberCtx member[kMembers];
  std::set<int> fail_dies;
  std::set<int> deadline_dies;  // members that complete DEADLINE
  std::set<int> hold_dies;
  double mreq_ready_p = 0.6;
  int member_latency_min = 20;
  int member_latency_max = 300;
  bool presenting_xcpl = false;
  int xcpl_member = 0;
  int member_reads = 0;
  int member_aborts = 0;
  int max_live = 0;
  std::vector<std::string> member_errors;

  // Table writes
  std::deque<std::array<uint32_t, 3>> tbl_queue;  // bank, addr, data

  // Client 0 traffic
  bool client0_on = false;
  std::deque<Client0Read> c0_reads;
  bool c0_ar_active = false;
  Client0Read c0_ar{};
  bool c0_aw_active = false;
  uint64_t c0_aw_addr = 0;
  int c0_aw_len = 0;
  std::deque<std::pair<uint64_t, int>> c0_w_bursts;
  int c0_w_beat = 0;
  int c0_b_expected = 0;
  int c0_b_received = 0;
  int c0_r_checked = 0;
  int c0_r_errors = 0;
  std::map<uint64_t, Beat> c0_written;

  // Event pulses
  int cnt_axi_error = 0;
  int cnt_xor = 0;
  std::vector<int> bus_error_ctx;

  Bench(int argc, char** argv, uint64_t seed)
      : context(new VerilatedContext), axi(seed * 7 + 1), rng(seed) {
    context->commandArgs(argc, argv);
    top.reset(new Vxor_unit_top(context.get()));
    axi.mem = &mem;
    top->cfg_scratch = kScratch;
    clearTables();
  }

  ~Bench() { top->final(); }

  bool chance(double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng) < p; }
  int uniform(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng); }

  // TABLES
  void clearTables() {
    for (int b = 0; b < 2; b++) {
      for (int d = 0; d < kDies; d++) die_group[b][d] = -1;
      for (int g = 0; g < kGroups; g++) group_members[b][g].clear();
    }
  }

  void setGroup(int bank, int group, const std::vector<int>& dies) {
    group_members[bank][group] = dies;
    for (int m = 0; m < kMembers; m++) {
      uint32_t data = 0;
      if (m < int(dies.size())) data = (1u << 8) | uint32_t(dies[m]);
      tbl_queue.push_back({uint32_t(bank), uint32_t(kTblGroupMember + group * 0x40 + m * 4), data});
    }
    for (int die : dies) setDieGroup(bank, die, group);
  }

  void setDieGroup(int bank, int die, int group) {
    die_group[bank][die] = group;
    uint32_t data = group < 0 ? 0u : ((1u << 8) | uint32_t(group));
    tbl_queue.push_back({uint32_t(bank), uint32_t(kTblDieGroup + die * 4), data});
  }

  std::set<int> otherMembers(int bank, int die) const {
    std::set<int> out;
    int g = die_group[bank][die];
    if (g < 0) return out;
    const auto& dies = group_members[bank][g];
    if (dies.size() < 2) return out;
    for (int d : dies)
      if (d != die) out.insert(d);
    return out;
  }

  // POLICY SIDE
  Job& start(int ctx, int die, int mask, uint64_t buf, int bank = 0) {
    Job job;
    job.ctx = ctx;
    job.gen = jobs.count(ctx) ? (jobs[ctx].gen + 1) & 15 : uniform(0, 15);
    job.die = die;
    job.plane = uniform(0, 3);
    job.block = uniform(0, 16383);
    job.wl = uniform(0, 1023);
    job.pt = uniform(0, 3);
    job.mask = mask;
    job.buf = buf;
    job.bank = bank;
    job.expect_members = otherMembers(bank, die);
    job.expect_status = job.expect_members.empty() ? kStUncorrectable : kStOk;
    job.start_cycle = cycle;
    job.deadline = uint32_t(uniform(0, (1 << 20) - 1));
    for (int i = 0; i < kCodewords * kCwBeats; i++) job.before.push_back(mem.read(buf + uint64_t(i) * 32));
    jobs[ctx] = job;
    desc_queue.push_back({ctx, job.deadline});
    xreq_queue.push_back({uint64_t(kStartKind), uint64_t(ctx), 0, 0});
    return jobs[ctx];
  }

  void abortJob(int ctx, int status) {
    xreq_queue.push_back({uint64_t(kAbortKind), uint64_t(ctx), uint64_t(status), 0});
    jobs[ctx].abort_cycle = cycle;
    jobs[ctx].abort_sent = true;
  }

  bool allDone() const {
    for (const auto& j : jobs)
      if (!j.second.done) return false;
    return true;
  }

  // CYCLE
  void setInputs() {
    // XOR requests, one per cycle, no ready
    // The descriptor of a job is broadcast at intake, long before its request.
    top->desc_wr_valid = 0;
    if (!desc_queue.empty() && top->rst_n) {
      auto d = desc_queue.front();
      desc_queue.pop_front();
      top->desc_wr_valid = 1;
      top->desc_wr_ctx = uint16_t(d.first);
      for (int i = 0; i < 4; i++) top->desc_wr_data[i] = uint32_t(uniform(0, 0x7fffffff));
      for (int b = 0; b < 20; b++) {
        int bit = 43 + b;
        uint32_t& word = top->desc_wr_data[bit / 32];
        word = (word & ~(1u << (bit % 32))) | (((d.second >> b) & 1u) << (bit % 32));
      }
    }
    top->xreq_valid = 0;
    if (!xreq_queue.empty() && desc_queue.empty() && top->rst_n) {
      auto req = xreq_queue.front();
      xreq_queue.pop_front();
      const Job& job = jobs[int(req[1])];
      top->xreq_valid = 1;
      top->xreq_kind = uint8_t(req[0]);
      top->xreq_ctx = uint16_t(job.ctx);
      top->xreq_gen = uint8_t(job.gen);
      top->xreq_status = uint8_t(req[2]);
      top->xreq_die = uint8_t(job.die);
      top->xreq_plane = uint8_t(job.plane);
      top->xreq_block = uint16_t(job.block);
      top->xreq_wl = uint16_t(job.wl);
      top->xreq_pt = uint8_t(job.pt);
      top->xreq_mask = uint8_t(job.mask);
      top->xreq_buf = job.buf;
      top->xreq_bank = uint8_t(job.bank);
    }
    top->xev_ready = chance(xev_ready_p);

    // Table writes
    top->tbl_wr_valid = 0;
    if (!tbl_queue.empty() && top->rst_n) {
      auto w = tbl_queue.front();
      tbl_queue.pop_front();
      top->tbl_wr_valid = 1;
      top->tbl_wr_bank = uint8_t(w[0]);
      top->tbl_wr_addr = uint16_t(w[1]);
      top->tbl_wr_data = w[2];
    }

    // Member jobs
    top->mreq_ready = chance(mreq_ready_p);
    if (!presenting_xcpl) pickCompletion();
    top->xcpl_valid = presenting_xcpl;
    if (presenting_xcpl) {
      const MemberCtx& m = member[xcpl_member];
      top->xcpl_ctx = uint16_t(kMemberFirst + xcpl_member);
      top->xcpl_gen = uint8_t(m.gen);
      top->xcpl_status = uint8_t(m.status);
      top->xcpl_pass = uint8_t(m.status == kStOk ? m.mask : 0);
    }

    // AXI slave
    axi.drive(cycle);
    top->m_axi_arready = axi.ar_ready_;
    top->m_axi_awready = axi.aw_ready_;
    top->m_axi_wready = axi.w_ready_;
    top->m_axi_rvalid = axi.r_active_;
    top->m_axi_rid = uint8_t(axi.r_id_);
    for (int i = 0; i < 8; i++) top->m_axi_rdata[i] = axi.r_data_[i];
    top->m_axi_rresp = uint8_t(axi.r_resp_);
    top->m_axi_rlast = axi.r_last_;
    top->m_axi_bvalid = axi.b_active_;
    top->m_axi_bid = uint8_t(axi.b_id_);
    top->m_axi_bresp = uint8_t(axi.b_resp_);

    // Client 0
    driveClient0();
  }

  void pickCompletion() {
    uint64_t best = UINT64_MAX;
    int pick = -1;
    for (int m = 0; m < kMembers; m++) {
      const MemberCtx& c = member[m];
      if (c.live && !c.hold && !c.queued && c.due <= cycle && c.due < best) {
        best = c.due;
        pick = m;
      }
    }
    if (pick < 0) return;
    MemberCtx& c = member[pick];
    c.queued = true;
    if (c.status == kStOk) {
      for (int cw = 0; cw < kCodewords; cw++) {
        if (!((c.mask >> cw) & 1)) continue;
        for (int beat = 0; beat < kCwBeats; beat++) {
          mem.write(c.buf + uint64_t(cw) * kCwBytes + uint64_t(beat) * 32,
                    memberBeat(c.die, c.plane, c.block, c.wl, c.pt, cw, beat));
        }
      }
    }
    presenting_xcpl = true;
    xcpl_member = pick;
  }

  void driveClient0() {
    top->axc0_arvalid = 0;
    top->axc0_awvalid = 0;
    top->axc0_wvalid = 0;
    top->axc0_rready = chance(0.7);
    top->axc0_bready = chance(0.7);
    // Every client 0 channel is offered during reset, and none may be taken.
    if (!top->rst_n) {
      top->axc0_arvalid = client0_on;
      top->axc0_awvalid = client0_on;
      top->axc0_wvalid = client0_on;
      return;
    }
    if (client0_on && !c0_ar_active && chance(0.1)) {
      c0_ar.addr = 0x1000'0000ull + uint64_t(uniform(0, 255)) * 32;
      c0_ar.len = uniform(0, 7);
      if (((c0_ar.addr & 0xFFF) + uint64_t(c0_ar.len + 1) * 32) > 0x1000) c0_ar.len = 0;
      c0_ar.beat = 0;
      c0_ar_active = true;
    }
    if (c0_ar_active) {
      top->axc0_arvalid = 1;
      top->axc0_araddr = c0_ar.addr;
      top->axc0_arlen = uint8_t(c0_ar.len);
    }
    if (client0_on && !c0_aw_active && chance(0.05) && c0_w_bursts.size() < 3) {
      c0_aw_addr = 0x2000'0000ull + uint64_t(uniform(0, 127)) * 32;
      c0_aw_len = uniform(0, 3);
      if (((c0_aw_addr & 0xFFF) + uint64_t(c0_aw_len + 1) * 32) > 0x1000) c0_aw_len = 0;
      c0_aw_active = true;
    }
    if (c0_aw_active) {
      top->axc0_awvalid = 1;
      top->axc0_awaddr = c0_aw_addr;
      top->axc0_awlen = uint8_t(c0_aw_len);
    }
    if (!c0_w_bursts.empty()) {
      top->axc0_wvalid = 1;
      uint64_t addr = c0_w_bursts.front().first + uint64_t(c0_w_beat) * 32;
      Beat data = xor_tb::hashBeat(addr ^ 0xC0C0ull ^ (uint64_t(c0_b_expected) << 40));
      for (int i = 0; i < 8; i++) top->axc0_wdata[i] = data[i];
      top->axc0_wlast = c0_w_beat == c0_w_bursts.front().second;
    }
  }

  void step() {
    setInputs();
    top->clk = 0;
    top->eval();

    // Handshakes seen before the edge
    bool xev_hs = top->xev_valid && top->xev_ready;
    bool mreq_hs = top->mreq_valid && top->mreq_ready;
    bool xcpl_hs = top->xcpl_valid && top->xcpl_ready;
    bool ar_hs = top->m_axi_arvalid && top->m_axi_arready;
    bool aw_hs = top->m_axi_awvalid && top->m_axi_awready;
    bool w_hs = top->m_axi_wvalid && top->m_axi_wready;
    bool r_hs = top->m_axi_rvalid && top->m_axi_rready;
    bool b_hs = top->m_axi_bvalid && top->m_axi_bready;
    bool c0_ar_hs = top->axc0_arvalid && top->axc0_arready;
    bool c0_aw_hs = top->axc0_awvalid && top->axc0_awready;
    bool c0_w_hs = top->axc0_wvalid && top->axc0_wready;
    bool c0_r_hs = top->axc0_rvalid && top->axc0_rready;
    bool c0_b_hs = top->axc0_bvalid && top->axc0_bready;

    if (!top->rst_n) {
      tc.check(!top->xcpl_ready && !top->axc0_arready && !top->axc0_awready && !top->axc0_wready &&
                   !top->m_axi_rready && !top->m_axi_bready,
               "no ready during reset");
    }

    if (xev_hs) onEvent();
    if (mreq_hs) onMemberRequest();
    if (xcpl_hs) {
      member[xcpl_member].live = false;
      member[xcpl_member].queued = false;
      presenting_xcpl = false;
    }
    if (ar_hs) axi.onAr(cycle, top->m_axi_arid, top->m_axi_araddr, top->m_axi_arlen, top->m_axi_arsize,
                        top->m_axi_arburst);
    if (aw_hs) axi.onAw(top->m_axi_awid, top->m_axi_awaddr, top->m_axi_awlen, top->m_axi_awsize,
                        top->m_axi_awburst);
    if (w_hs) {
      Beat data;
      for (int i = 0; i < 8; i++) data[i] = top->m_axi_wdata[i];
      axi.onW(cycle, data, top->m_axi_wstrb, top->m_axi_wlast);
    }
    if (r_hs) axi.onR();
    if (b_hs) axi.onB();
    if (c0_ar_hs) {
      c0_reads.push_back(c0_ar);
      c0_ar_active = false;
    }
    if (c0_aw_hs) {
      c0_w_bursts.push_back({c0_aw_addr, c0_aw_len});
      c0_aw_active = false;
    }
    if (c0_w_hs) {
      uint64_t addr = c0_w_bursts.front().first + uint64_t(c0_w_beat) * 32;
      Beat data;
      for (int i = 0; i < 8; i++) data[i] = top->axc0_wdata[i];
      c0_written[addr] = data;
      if (c0_w_beat == c0_w_bursts.front().second) {
        c0_w_bursts.pop_front();
        c0_w_beat = 0;
        c0_b_expected++;
      } else {
        c0_w_beat++;
      }
    }
    if (c0_r_hs) onClient0Read();
    if (c0_b_hs) {
      c0_b_received++;
      tc.check(top->axc0_bresp == 0, "client 0 write response OKAY");
    }
    if (top->cnt_axi_error) cnt_axi_error++;
    if (top->cnt_xor) cnt_xor++;
    if (top->bus_error_valid) bus_error_ctx.push_back(top->bus_error_ctx);

    top->clk = 1;
    top->eval();
    cycle++;
  }

  void onClient0Read() {
    if (!tc.check(!c0_reads.empty(), "client 0 read data belongs to a read")) return;
    Client0Read& rd = c0_reads.front();
    uint64_t addr = rd.addr + uint64_t(rd.beat) * 32;
    Beat expect = mem.read(addr);
    bool same = true;
    for (int i = 0; i < 8; i++) same = same && (top->axc0_rdata[i] == expect[i]);
    if (!same || top->axc0_rresp != 0 || bool(top->axc0_rlast) != (rd.beat == rd.len)) c0_r_errors++;
    c0_r_checked++;
    if (++rd.beat > rd.len) c0_reads.pop_front();
  }

  void onEvent() {
    int ctx = top->xev_ctx;
    int kind = top->xev_kind;
    std::string where = "event for context " + std::to_string(ctx);
    if (!tc.check(jobs.count(ctx) != 0, where + " names a started job")) {
      std::printf("  kind %d gen %d status %d at cycle %llu\n", kind, int(top->xev_gen), int(top->xev_status),
                  (unsigned long long)cycle);
      return;
    }
    Job& job = jobs[ctx];
    if (!tc.check(top->xev_gen == job.gen, where + " generation")) return;
    if (job.done && job.abort_sent && kind == kEvDone) {
      job.abort_sent = false;
      return;
    }
    if (!tc.check(!job.done, where + " after its DONE")) return;
    if (kind == kEvGrant) {
      tc.check(!job.granted, where + " granted twice");
      job.granted = true;
      grants++;
    } else {
      job.done = true;
      job.status = top->xev_status;
      job.pass = top->xev_pass;
      job.done_cycle = cycle;
      dones++;
    }
  }

  int member_deadline_errors = 0;
  int member_deadlines_checked = 0;

  void onMemberRequest() {
    uint32_t w[4];
    for (int i = 0; i < 4; i++) w[i] = top->mreq_data[i];
    auto field = [&](int lsb, int width) -> uint64_t {
      uint64_t v = 0;
      for (int i = 0; i < width; i++) v |= uint64_t((w[(lsb + i) / 32] >> ((lsb + i) % 32)) & 1u) << i;
      return v;
    };
    int ctx = top->mreq_ctx;
    int kind = int(field(8, 2));
    uint32_t deadline = top->mreq_deadline;
    int m = ctx - kMemberFirst;
    if (!tc.check(m >= 0 && m < kMembers, "member request names a member context")) return;
    if (kind == kReqAbort) {
      member_aborts++;
      if (!member[m].live) {
        member_errors.push_back("abort of a member context that is not live");
        return;
      }
      if (!member[m].queued) {
        member[m].hold = false;
        member[m].status = kStAborted;
        member[m].due = cycle + uint64_t(uniform(1, 20));
      }
      return;
    }
    if (!tc.check(kind == kReqRead, "member request kind")) return;
    member_reads++;
    if (member[m].live) {
      member_errors.push_back("read of a live member context");
      return;
    }
    MemberCtx& c = member[m];
    c.live = true;
    c.gen = (c.gen + 1) & 15;
    c.die = int(field(16, 7));
    c.plane = int(field(24, 2));
    c.pt = int(field(26, 2));
    c.mask = int(field(28, 4));
    c.block = int(field(32, 14));
    c.wl = int(field(48, 10));
    c.buf = field(80, 48);
    c.hold = hold_dies.count(c.die) != 0;
    c.fail = fail_dies.count(c.die) != 0 || deadline_dies.count(c.die) != 0;
    c.status = deadline_dies.count(c.die) ? kStDeadline : c.fail ? kStUncorrectable : kStOk;
    c.queued = false;
    c.due = cycle + uint64_t(uniform(member_latency_min, member_latency_max));
    int live = 0;
    for (const MemberCtx& other : member) live += other.live ? 1 : 0;
    max_live = std::max(max_live, live);
    if (field(10, 1) != 0) member_errors.push_back("member read with the host bit");
    if (field(64, 16) != 0) member_errors.push_back("member read with a time budget");
    if (c.buf != kScratch + uint64_t(m) * 4 * kCwBytes) member_errors.push_back("member buffer address");

    // Attribute the read to the running job with the same address. The
    // deadline word is sampled with the request.
    bool found = false;
    bool same_deadline = false;
    for (auto& entry : jobs) {
      Job& job = entry.second;
      if (job.done || job.plane != c.plane || job.block != c.block || job.wl != c.wl || job.pt != c.pt ||
          job.mask != c.mask)
        continue;
      found = true;
      if (!job.expect_members.count(c.die)) member_errors.push_back("member read of a die outside the stripe");
      job.members_read.insert(c.die);
      if (job.deadline == deadline) same_deadline = true;
    }
    if (!found) member_errors.push_back("member read for no running job");
    ++member_deadlines_checked;
    if (found && !same_deadline) {
      member_errors.push_back("member read without its job's deadline");
      ++member_deadline_errors;
    }
  }

  // CONTROL
  void resetFor(int cycles) {
    top->rst_n = 0;
    for (int i = 0; i < cycles; i++) step();
    axi.reset();
    for (auto& m : member) m = MemberCtx();
    presenting_xcpl = false;
    xreq_queue.clear();
    tbl_queue.clear();
    jobs.clear();
    c0_reads.clear();
    c0_ar_active = false;
    c0_aw_active = false;
    c0_w_bursts.clear();
    c0_w_beat = 0;
    c0_b_expected = c0_b_received = 0;
    top->rst_n = 1;
  }

  bool runUntil(uint64_t limit, const std::function<bool()>& done) {
    uint64_t end = cycle + limit;
    while (cycle < end) {
      step();
      if (done()) return true;
    }
    return false;
  }

  // The answer to an abort that raced its job's DONE follows within a few cycles, so the
  // bench waits past it before the next test forgets the job.
  bool drain(uint64_t limit = 200000) {
    bool done = runUntil(limit, [&] { return allDone() && xreq_queue.empty() && axi.idle(); });
    runUntil(300, [] { return false; });
    return done && allDone();
  }

  void loadTables() {
    runUntil(100000, [&] { return tbl_queue.empty(); });
    for (int i = 0; i < 4; i++) step();
  }

  // Checks of a finished job against the testbench's own XOR of its members.
  void checkJob(const Job& job, const std::string& name) {
    std::string where = name + " context " + std::to_string(job.ctx);
    tc.check(job.done, where + ": DONE");
    bool status_ok = job.status == job.expect_status ||
                     (job.any_status && (job.status == kStOk || job.status == kStUncorrectable));
    if (!tc.check(status_ok, where + ": status")) {
      std::printf("  status %d expected %d\n", job.status, job.expect_status);
    }
    if (job.status != kStOk) {
      tc.check(job.pass == 0, where + ": no pass mask on failure");
      return;
    }
    tc.check(job.granted, where + ": GRANT before DONE");
    tc.check(job.pass == job.mask, where + ": pass mask");
    tc.check(std::set<int>(job.members_read.begin(), job.members_read.end()) == job.expect_members &&
                 job.members_read.size() == job.expect_members.size(),
             where + ": every other member read once");
    int bad = 0;
    for (int cw = 0; cw < kCodewords; cw++) {
      for (int beat = 0; beat < kCwBeats; beat++) {
        uint64_t addr = job.buf + uint64_t(cw) * kCwBytes + uint64_t(beat) * 32;
        Beat expect;
        if ((job.mask >> cw) & 1) {
          expect = Beat{};
          for (int die : job.expect_members)
            expect = xor_tb::xorBeat(expect, memberBeat(die, job.plane, job.block, job.wl, job.pt, cw, beat));
        } else {
          expect = job.before[size_t(cw * kCwBeats + beat)];
        }
        if (mem.read(addr) != expect) bad++;
      }
    }
    if (!tc.check(bad == 0, where + ": rebuilt data")) std::printf("  %d beats differ\n", bad);
  }

  void checkModels(const std::string& name) {
    tc.check(axi.errors.list.empty(), name + ": AXI rules at the memory");
    tc.check(member_errors.empty(), name + ": member requests");
    for (size_t i = 0; i < member_errors.size() && i < 5; i++) std::printf("  %s\n", member_errors[i].c_str());
    axi.errors.list.clear();
    member_errors.clear();
  }
};

// Buffers sit 32-byte aligned at offsets that make bursts meet 4 KiB boundaries.
uint64_t bufferFor(int index) { return 0x4000'0000ull + uint64_t(index) * 0x10000 + 0xFE0 - (index % 4) * 0x40; }

void standardTables(Bench& b) {
  b.clearTables();
  for (int bank = 0; bank < 2; bank++) {
    b.setGroup(bank, 0, {0, 1, 2, 3});
    b.setGroup(bank, 1, {8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23});
    b.setGroup(bank, 2, {30, 31});
    b.setGroup(bank, 3, {40});
    b.setGroup(bank, 4, {50, 51, 52});
    b.setGroup(bank, 5, {60, 61, 62, 63, 64});
  }
  // Bank 1 moves die 3 into its own group of two.
  b.setGroup(1, 6, {3, 70});
  b.setDieGroup(0, 99, -1);
  b.loadTables();
}

// TESTS
void checkDrain(Bench& b, const std::string& name) {
  bool ok = b.drain();
  b.tc.check(ok, name + ": every job done and the bus idle");
}

void testStripes(Bench& b) {
  const std::string name = "stripes";
  struct Case {
    int die;
    int mask;
    int bank;
  } cases[] = {{0, 0xF, 0}, {9, 0x5, 0}, {30, 0x8, 0}, {52, 0x3, 0}, {3, 0xF, 1}, {61, 0x2, 0}, {12, 0x6, 1},
               {2, 0x1, 0}};
  int ctx = 10;
  for (const Case& c : cases) b.start(ctx++, c.die, c.mask, bufferFor(ctx), c.bank);
  checkDrain(b, name);
  for (const auto& j : b.jobs) b.checkJob(j.second, name);
  b.tc.check(b.axi.reads_ahead_of_writes > 0, name + ": reads went ahead of earlier writes");
  b.tc.check(b.cnt_xor == int(sizeof(cases) / sizeof(cases[0])), name + ": one XOR count per stripe");
  b.checkModels(name);
}

// Two stripes of 15 members each share the 16 member contexts.
void testContextShortage(Bench& b) {
  const std::string name = "member context shortage";
  b.jobs.clear();
  b.max_live = 0;
  b.member_latency_min = 200;
  b.member_latency_max = 600;
  b.start(90, 8, 0xF, bufferFor(90), 0);
  b.start(91, 23, 0x7, bufferFor(91), 1);
  checkDrain(b, name);
  for (const auto& j : b.jobs) b.checkJob(j.second, name);
  b.tc.check(b.max_live == 16, name + ": every member context in use at once");
  b.member_latency_min = 20;
  b.member_latency_max = 300;
  b.checkModels(name);
}

void testNoGroup(Bench& b) {
  const std::string name = "no stripe";
  b.jobs.clear();
  int writes_before = b.axi.write_bursts[kXorId];
  int reads_before = b.member_reads;
  int starts_before = b.cnt_xor;
  Job& lone = b.start(20, 40, 0xF, bufferFor(20));
  Job& none = b.start(21, 99, 0xF, bufferFor(21));
  Job& unset = b.start(22, 120, 0x3, bufferFor(22));
  lone.expect_status = none.expect_status = unset.expect_status = kStUncorrectable;
  checkDrain(b, name);
  for (const auto& j : b.jobs) b.checkJob(j.second, name);
  b.tc.check(b.axi.write_bursts[kXorId] == writes_before, name + ": no AXI traffic");
  b.tc.check(b.member_reads == reads_before, name + ": no member reads");
  b.tc.check(b.cnt_xor == starts_before, name + ": not counted as XOR recoveries");
  b.checkModels(name);
}

void testMoreJobsThanEngines(Bench& b) {
  const std::string name = "more jobs than engines";
  b.jobs.clear();
  for (int i = 0; i < 12; i++) {
    int dies[] = {1, 10, 31, 50, 63, 17};
    b.start(100 + i, dies[i % 6], 1 + (i % 15), bufferFor(100 + i), i % 2 == 0 ? 0 : 1);
  }
  // A job that waits behind the others is aborted from the wait list.
  b.runUntil(3, [] { return false; });
  b.abortJob(111, kStAborted);
  b.jobs[111].expect_status = kStAborted;
  checkDrain(b, name);
  for (const auto& j : b.jobs) b.checkJob(j.second, name);
  const Job& waited = b.jobs[111];
  b.tc.check(!waited.granted, name + ": waiting job was never granted");
  b.tc.check(waited.done_cycle - waited.abort_cycle < 40, name + ": abort of a waiting job answers at once");
  b.checkModels(name);
}

void testBusErrorThenNext(Bench& b, int resp, bool on_write) {
  const std::string name = std::string(on_write ? "write" : "read") + (resp == 2 ? " SLVERR" : " DECERR") +
                           " then the next stripe";
  b.jobs.clear();
  b.bus_error_ctx.clear();
  int errors_before = b.cnt_axi_error;

  // Engine 1 is held by a stripe whose members never complete on their own.
  b.hold_dies = {60, 61, 62, 63, 64};
  Job& held = b.start(30, 60, 0xF, bufferFor(30));
  held.expect_status = kStDeadline;
  b.runUntil(2000, [&] { return held.granted; });

  // The erroring stripe and the next one then share engine 0.
  Job& first = b.start(31, 10, 0xF, bufferFor(31));
  first.expect_status = kStBusError;
  Job& next = b.start(32, 1, 0xF, bufferFor(32));
  if (on_write) {
    b.axi.write_error_id = kXorId;
    b.axi.write_error_countdown = 3;
    b.axi.write_error_resp = resp;
  } else {
    b.axi.read_error_id = kXorId;
    b.axi.read_error_countdown = 5;
    b.axi.read_error_resp = resp;
  }
  b.runUntil(100000, [&] { return b.jobs[31].done && b.jobs[32].done; });
  b.abortJob(30, kStDeadline);
  checkDrain(b, name);
  for (const auto& j : b.jobs) b.checkJob(j.second, name);
  b.tc.check(b.jobs[32].granted && b.jobs[32].done_cycle > b.jobs[31].done_cycle,
             name + ": next stripe ran after the failed one");
  b.tc.check(b.cnt_axi_error > errors_before, name + ": AXI error counted");
  b.tc.check(b.bus_error_ctx.size() == 1 && b.bus_error_ctx[0] == 31, name + ": bus error names the job");
  b.hold_dies.clear();
  b.checkModels(name);
}

void testAbortPassedOn(Bench& b, int status) {
  const std::string name = status == kStAborted ? "abort passed to members" : "deadline passed to members";
  b.jobs.clear();
  b.hold_dies = {9, 11, 13, 15, 17, 19, 21, 23};
  int aborts_before = b.member_aborts;
  Job& job = b.start(40, 8, 0xF, bufferFor(40));
  job.expect_status = status;
  // Wait until the walk is done and every non-held member came back.
  b.runUntil(20000, [&] { return job.members_read.size() == job.expect_members.size(); });
  b.runUntil(2000, [] { return false; });
  b.abortJob(40, status);
  checkDrain(b, name);
  b.checkJob(b.jobs[40], name);
  b.tc.check(b.member_aborts - aborts_before == 8, name + ": each held member aborted once");
  b.tc.check(b.jobs[40].granted, name + ": job was running");
  b.hold_dies.clear();
  b.checkModels(name);
}

void testMemberFailure(Bench& b) {
  const std::string name = "member failure";
  b.jobs.clear();
  b.fail_dies = {62};
  b.hold_dies = {64};
  Job& job = b.start(50, 60, 0x9, bufferFor(50));
  job.expect_status = kStUncorrectable;
  checkDrain(b, name);
  b.checkJob(b.jobs[50], name);
  b.fail_dies.clear();
  b.hold_dies.clear();
  b.checkModels(name);
}

// A member shares its job's deadline, so a member that completes DEADLINE
// stops the stripe with DEADLINE and not UNCORRECTABLE, whether or not the
// policy's own deadline abort follows.
void testMemberDeadline(Bench& b, bool policy_abort) {
  const std::string name = policy_abort ? "member deadline before the job's abort" : "member deadline";
  b.jobs.clear();
  b.deadline_dies = {62};
  b.hold_dies = {64, 66};
  int ctx = policy_abort ? 51 : 52;
  Job& job = b.start(ctx, 60, 0x9, bufferFor(ctx));
  job.expect_status = kStDeadline;
  if (policy_abort) {
    b.runUntil(20000, [&] { return b.jobs[ctx].members_read.count(62) != 0; });
    b.runUntil(200, [] { return false; });
    b.abortJob(ctx, kStDeadline);
  }
  checkDrain(b, name);
  b.checkJob(b.jobs[ctx], name);
  b.tc.check(b.jobs[ctx].granted, name + ": job was running");
  b.deadline_dies.clear();
  b.hold_dies.clear();
  b.checkModels(name);
}

void testResetMidStripe(Bench& b) {
  const std::string name = "reset in mid-stripe";
  b.jobs.clear();
  b.client0_on = true;
  b.start(60, 12, 0xF, bufferFor(60));
  b.start(61, 2, 0xF, bufferFor(61));
  b.runUntil(100000, [&] { return b.axi.write_bursts[kXorId] > 0 && b.member_reads > 0 && !b.c0_reads.empty(); });
  b.runUntil(37, [] { return false; });
  b.resetFor(5);
  b.client0_on = false;
  b.bus_error_ctx.clear();

  // First cycle after reset: a client 0 read, a table write and an abort of an unknown job.
  b.top->rst_n = 1;
  b.c0_ar = {0x1000'0000ull, 3, 0};
  b.c0_ar_active = true;
  b.client0_on = true;
  Job ghost;
  ghost.ctx = 77;
  ghost.gen = 5;
  ghost.expect_status = kStAborted;
  b.jobs[77] = ghost;
  b.xreq_queue.push_back({uint64_t(kAbortKind), 77, uint64_t(kStAborted), 0});
  standardTables(b);
  b.client0_on = false;
  b.runUntil(2000, [&] { return b.c0_reads.empty() && !b.c0_ar_active && b.jobs[77].done; });
  b.tc.check(b.c0_r_checked > 0 && b.c0_r_errors == 0, name + ": client 0 read right after reset");
  b.tc.check(b.jobs[77].done && b.jobs[77].status == kStAborted && !b.jobs[77].granted,
             name + ": abort right after reset answered");

  // A whole stripe after the reset.
  b.jobs.erase(77);
  b.start(62, 12, 0xF, bufferFor(62));
  checkDrain(b, name);
  b.tc.check(b.bus_error_ctx.empty(), name + ": no bus error event after the reset");
  for (const auto& j : b.jobs) b.checkJob(j.second, name);
  b.checkModels(name);
}

void testArbitration(Bench& b) {
  const std::string name = "client arbitration";
  b.jobs.clear();
  b.client0_on = true;
  b.c0_r_checked = b.c0_r_errors = 0;
  for (int i = 0; i < 6; i++) b.start(70 + i, i % 2 ? 14 : 51, 0xF, bufferFor(70 + i));
  // Client 0 keeps the bus busy until every stripe is done.
  bool done = b.runUntil(2000000, [&] { return b.allDone(); });
  b.tc.check(done, name + ": every job done");
  b.client0_on = false;
  checkDrain(b, name);
  b.runUntil(5000, [&] { return b.c0_reads.empty() && b.c0_w_bursts.empty() && !b.c0_ar_active &&
                                !b.c0_aw_active && b.c0_b_received == b.c0_b_expected && b.axi.idle(); });
  for (const auto& j : b.jobs) b.checkJob(j.second, name);
  b.tc.check(b.c0_r_checked > 100 && b.c0_r_errors == 0, name + ": client 0 read data routed by ID");
  b.tc.check(b.c0_b_expected > 10 && b.c0_b_received == b.c0_b_expected, name + ": client 0 write responses");
  int wrong = 0;
  for (const auto& w : b.c0_written)
    if (b.mem.read(w.first) != w.second) wrong++;
  b.tc.check(!b.c0_written.empty() && wrong == 0, name + ": client 0 writes landed in AW order");
  b.tc.check(b.axi.read_bursts[kClient0Id] > 0 && b.axi.read_bursts[kXorId] > 0, name + ": both IDs read");
  b.checkModels(name);
}

void testRandom(Bench& b, int rounds) {
  const std::string name = "random stripes";
  int dies[] = {0, 3, 9, 16, 23, 30, 31, 40, 50, 52, 60, 64, 99};
  for (int round = 0; round < rounds; round++) {
    b.jobs.clear();
    int count = b.uniform(1, 10);
    for (int i = 0; i < count; i++) {
      int ctx = b.uniform(0, 255);
      if (b.jobs.count(ctx)) continue;
      Job& job = b.start(ctx, dies[b.uniform(0, 12)], b.uniform(1, 15), bufferFor(ctx), b.uniform(0, 1));
      if (b.chance(0.15)) {
        job.expect_status = b.chance(0.5) ? kStAborted : kStDeadline;
        job.any_status = true;
        int status = job.expect_status;
        b.runUntil(uint64_t(b.uniform(0, 400)), [] { return false; });
        b.abortJob(ctx, status);
      }
    }
    b.xev_ready_p = b.chance(0.5) ? 1.0 : 0.3;
    b.mreq_ready_p = b.chance(0.5) ? 1.0 : 0.3;
    checkDrain(b, name);
    for (const auto& j : b.jobs) b.checkJob(j.second, name + " round " + std::to_string(round));
  }
  b.xev_ready_p = 0.7;
  b.mreq_ready_p = 0.6;
  b.checkModels(name);
}

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 1;
  int rounds = 20;
  for (int i = 1; i + 1 < argc; i++) {
    if (std::string(argv[i]) == "--seed") seed = std::strtoull(argv[i + 1], nullptr, 10);
    if (std::string(argv[i]) == "--rounds") rounds = std::atoi(argv[i + 1]);
  }
  Bench b(argc, argv, seed);
  b.resetFor(4);
  standardTables(b);

  testStripes(b);
  testNoGroup(b);
  testContextShortage(b);
  testMoreJobsThanEngines(b);
  testBusErrorThenNext(b, xor_tb::kRespSlverr, false);
  testBusErrorThenNext(b, xor_tb::kRespDecerr, false);
  testBusErrorThenNext(b, xor_tb::kRespSlverr, true);
  testAbortPassedOn(b, kStAborted);
  testAbortPassedOn(b, kStDeadline);
  testMemberFailure(b);
  testMemberDeadline(b, false);
  testMemberDeadline(b, true);
  testArbitration(b);
  testResetMidStripe(b);
  testRandom(b, rounds);

  std::printf("coverage: reads ahead of writes %d, interleaved read beats %d, member reads %d, aborts %d\n",
              b.axi.reads_ahead_of_writes, b.axi.interleaved_beats, b.member_reads, b.member_aborts);
  b.tc.check(b.member_deadlines_checked > 100 && b.member_deadline_errors == 0,
             "member reads carry their job's deadline (" + std::to_string(b.member_deadlines_checked) +
                 " checked)");
  return b.tc.finish();
}
