#include "dispatcher.h"

#include <algorithm>

#include "top_env.h"

namespace rrm_dv {

bool PacketDispatcher::draw(unsigned per_mille) { return per_mille && env_.rng() % 1000 < per_mille; }

// A tag neither live nor queued, nor planned for this packet
unsigned PacketDispatcher::freeTag(const std::vector<Request>& planned) {
  for (unsigned attempt = 0; attempt < 512; ++attempt) {
    const unsigned tag = unsigned(env_.rng() % 256);
    if (env_.model.live(tag) || env_.tagQueued(tag)) continue;
    bool used = false;
    for (const Request& r : planned) used |= r.tag == tag;
    if (!used) return tag;
  }
  return 256;
}

unsigned PacketDispatcher::liveTag() {
  if (env_.model.jobs().empty()) return 256;
  auto it = env_.model.jobs().begin();
  std::advance(it, long(env_.rng() % env_.model.jobs().size()));
  return it->first;
}

Request PacketDispatcher::read(unsigned tag, unsigned die, unsigned stripe, unsigned plane, unsigned wordline,
                               unsigned page_type, bool host) {
  Request r;
  r.tag = tag;
  r.kind = kKindRead;
  r.host = host;
  r.die = die;
  r.plane = plane & 3;
  r.block = blockOf(stripe, plane & 3);
  r.wordline = wordline;
  r.page_type = page_type;
  r.mask = mix_.all_codewords ? 0xf : 1 + unsigned(env_.rng() % 15);
  r.budget = mix_.budget;
  r.buffer = 0x100000ULL * (tag + 1);
  r.pace = 0;
  return r;
}

PacketPlan PacketDispatcher::send() {
  PacketPlan plan;
  const unsigned gap = env_.model.config.planeGap();
  const unsigned die = unsigned(env_.rng() % mix_.dies);
  const unsigned stripe = mix_.first_stripe + unsigned(env_.rng() % mix_.stripes);
  const unsigned wordline = unsigned(env_.rng() % mix_.wordlines);
  const unsigned page_type = unsigned(env_.rng() % kPageTypes);
  const bool host = env_.rng() % 100 < mix_.host_percent;
  const unsigned size = env_.rng() % 100 < mix_.single_percent ? 1 : 2 + unsigned(env_.rng() % 3);
  std::vector<unsigned> planes = {0, 1, 2, 3};
  std::shuffle(planes.begin(), planes.end(), env_.rng);

  std::vector<Request>& out = plan.transfers;
  std::vector<unsigned> page_tags;
  for (unsigned n = 0; n < size; ++n) {
    int pause = 0;
    if (n > 0 && draw(mix_.short_pause) && gap > 1) {
      pause = 1 + int(env_.rng() % (gap - 1));
    } else if (n > 0 && draw(mix_.long_pause)) {
      pause = int(gap + env_.rng() % 9);
    }
    // Requests between the reads of the packet
    if (n > 0 && draw(mix_.abort)) {
      Request abort;
      abort.kind = kKindAbort;
      abort.tag = env_.rng() % 2 ? page_tags[env_.rng() % page_tags.size()] : liveTag();
      abort.pace = pause;
      pause = 0;
      if (abort.tag < 256) out.push_back(abort);
    }
    if (n > 0 && draw(mix_.duplicate)) {
      const unsigned tag = env_.rng() % 2 ? page_tags[env_.rng() % page_tags.size()] : liveTag();
      if (tag < 256) {
        Request copy = read(tag, die, stripe, planes[n], wordline, page_type, host);
        copy.pace = pause;
        pause = 0;
        out.push_back(copy);
      }
    }
    if (n > 0 && draw(mix_.bad)) {
      Request bad;
      bad.kind = 2 + unsigned(env_.rng() % 2);
      bad.tag = unsigned(env_.rng() % 256);
      bad.pace = pause;
      pause = 0;
      out.push_back(bad);
    }
    const unsigned tag = freeTag(out);
    if (tag >= 256) break;
    Request r = read(tag, die, stripe, planes[n], wordline, page_type, host);
    if (n > 0 && draw(mix_.misfit)) {
      switch (env_.rng() % 5) {
        case 0:
          r.die = (die + 1 + unsigned(env_.rng() % (mix_.dies > 1 ? mix_.dies - 1 : 1))) % mix_.dies;
          break;
        case 1:
          r.wordline = (wordline + 1 + unsigned(env_.rng() % (mix_.wordlines - 1))) % mix_.wordlines;
          break;
        case 2:
          r.page_type = (page_type + 1 + unsigned(env_.rng() % 3)) % kPageTypes;
          break;
        case 3:
          r.host = !host;
          break;
        default:
          r.plane = planes[env_.rng() % n];
          r.block = blockOf(stripe, r.plane);
          break;
      }
    }
    r.pace = pause;
    out.push_back(r);
    page_tags.push_back(tag);
    ++plan.reads;
  }
  if (out.empty()) return plan;

  // The first transfer follows a packet that ended at its gap only after a long pause
  out.front().pace = next_pace_;
  next_pace_ = -1;
  if (size > 1 && draw(mix_.abort_last)) {
    Request abort;
    abort.kind = kKindAbort;
    abort.tag = page_tags[env_.rng() % page_tags.size()];
    abort.pace = 0;
    out.push_back(abort);
  }
  for (Request& r : out) r.last = false;
  if (draw(mix_.gap_end)) {
    plan.tlast = false;
    next_pace_ = int(gap + env_.rng() % 9);
  } else {
    out.back().last = true;
  }
  for (const Request& r : out) env_.send(r);
  ++packets;
  reads += plan.reads;
  return plan;
}

PacketPlan PacketDispatcher::sendPage(unsigned die, unsigned stripe, unsigned wordline, unsigned page_type,
                                      const std::vector<unsigned>& planes, bool host, unsigned mask) {
  PacketPlan plan;
  for (unsigned plane : planes) {
    const unsigned tag = freeTag(plan.transfers);
    if (tag >= 256) break;
    Request r = read(tag, die, stripe, plane, wordline, page_type, host);
    r.mask = mask;
    r.last = false;
    plan.transfers.push_back(r);
    ++plan.reads;
  }
  if (plan.transfers.empty()) return plan;
  plan.transfers.front().pace = next_pace_;
  next_pace_ = -1;
  plan.transfers.back().last = true;
  for (const Request& r : plan.transfers) env_.send(r);
  ++packets;
  reads += plan.reads;
  return plan;
}

}  // namespace rrm_dv
