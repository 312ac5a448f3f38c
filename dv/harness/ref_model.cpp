#include "ref_model.h"

#include <algorithm>
#include <cstdio>
#include <sstream>

namespace rrm_dv {

const char* statusName(unsigned status) {
  static const char* const names[] = {
      "OK",       "UNCORRECTABLE", "ERASED",   "PROGRAM_INTERRUPTED", "ABORTED", "OP_TIMEOUT",
      "OP_ERROR", "DEADLINE",      "BUS_ERROR"};
  return status < 9 ? names[status] : "RESERVED";
}

std::vector<unsigned> TableBank::pageLevels(unsigned page_type) const {
  std::vector<unsigned> levels;
  for (unsigned level = 0; level < kQlcLevels; ++level) {
    if (level_map[level].page_type == page_type) levels.push_back(level);
  }
  return levels;
}

namespace {

std::string offsetsText(const LevelOffsets& offsets, const std::vector<unsigned>& levels) {
  std::ostringstream text;
  for (unsigned level : levels) text << " L" << level << "=" << int(offsets[level]);
  return text.str();
}

}  // namespace

RefModel::RefModel() { reset(); }

void RefModel::reset() {
  jobs_.clear();
  cache_.clear();
  block_generation_.clear();
  erase_cycle_.clear();
  generation_known_.fill(false);
  count.fill(0);
  hit_or_miss_open = 0;
}

unsigned RefModel::zoneOf(unsigned wordline) const {
  if (wordline >= config.zone[2]) return 3;
  if (wordline >= config.zone[1]) return 2;
  if (wordline >= config.zone[0]) return 1;
  return 0;
}

JobModel* RefModel::job(unsigned tag) {
  auto it = jobs_.find(tag);
  return it == jobs_.end() ? nullptr : &it->second;
}

// INTAKE
RefModel::Intake RefModel::request(const Request& request, uint64_t cycle, uint64_t usec) {
  if (request.kind == kKindAbort) {
    JobModel* live_job = job(request.tag);
    if (!live_job) {
      ++count[kCntBadReq];
      return Intake::kBadRequest;
    }
    if (!live_job->abort_seen) {
      live_job->abort_seen = true;
      live_job->abort_cycle = cycle;
    }
    return Intake::kAbort;
  }
  if (request.kind != kKindRead) {
    ++count[kCntBadReq];
    return Intake::kBadRequest;
  }
  if (live(request.tag)) {
    ++count[kCntDupTag];
    return Intake::kDuplicate;
  }
  ++count[kCntRequests];

  JobModel j;
  j.request = request;
  j.zone = zoneOf(request.wordline);
  j.bank = active_bank;
  j.accept_cycle = cycle;
  j.accept_usec = usec;
  j.deadline_usec = usec + (request.budget ? request.budget : config.time_budget);
  j.blkgen = block_generation_[{request.die, request.block}];

  // Lookup outcomes
  struct Outcome {
    bool hit;
    LevelOffsets offsets;
  };
  std::vector<Outcome> outcomes;
  const ZoneKey key{request.die, request.block, j.zone};
  auto it = cache_.find(key);
  bool hit_now = false;
  if (it != cache_.end() && it->second.valid[request.page_type] && it->second.blkgen == j.blkgen) {
    hit_now = true;
    ++hit_expected;
    outcomes.push_back({true, it->second.offsets});
  } else {
    outcomes.push_back({false, LevelOffsets{}});
  }
  if (it != cache_.end() && cycle < it->second.written_cycle + update_window) {
    const CacheEntry& entry = it->second;
    if (entry.had_previous && entry.previous_valid[request.page_type]) {
      outcomes.push_back({true, entry.previous_offsets});
    } else {
      outcomes.push_back({false, LevelOffsets{}});
    }
  }
  auto erased = erase_cycle_.find({request.die, request.block});
  if (erased != erase_cycle_.end() && erased->second + 1 >= cycle) {
    // An erase in the same cycle may land after the lookup
    outcomes.push_back({true, LevelOffsets{}});
    outcomes.back().hit = false;
  }
  if (hit_now && (allow_eviction_miss || cache_.size() > 8)) outcomes.push_back({false, LevelOffsets{}});

  bool any_hit = false;
  bool any_miss = false;
  for (const Outcome& outcome : outcomes) {
    // Drop duplicates
    bool seen = false;
    for (const Ladder& l : j.ladders) {
      seen |= l.hit == outcome.hit && (!outcome.hit || l.hit_offsets == outcome.offsets);
    }
    if (seen) continue;
    Ladder ladder;
    ladder.hit = outcome.hit;
    ladder.hit_offsets = outcome.offsets;
    ladder.failing = request.mask;
    ladder.method = kMethodFirst;
    j.ladders.push_back(ladder);
    any_hit |= outcome.hit;
    any_miss |= !outcome.hit;
  }
  if (any_hit && any_miss) {
    ++hit_or_miss_open;
  } else if (any_hit) {
    ++count[kCntHit];
  } else {
    ++count[kCntMiss];
  }
  jobs_[request.tag] = j;
  return Intake::kAccepted;
}

void RefModel::erase(unsigned die, unsigned block, uint64_t cycle) {
  unsigned& generation = block_generation_[{die, block}];
  generation = (generation + 1) & 0xff;
  erase_cycle_[{die, block}] = cycle;
  for (auto it = cache_.begin(); it != cache_.end();) {
    if (it->first.die == die && it->first.block == block) {
      it = cache_.erase(it);
    } else {
      ++it;
    }
  }
  for (auto& entry : jobs_) {
    if (entry.second.request.die == die && entry.second.request.block == block) {
      entry.second.erased_after_lookup = true;
    }
  }
}

// LADDER
unsigned RefModel::classify(bool pass, unsigned corrected, unsigned ones,
                            bool syndrome_only) const {
  if (ones >= config.erased_ones) return kClassErased;
  if (ones <= config.pi_ones) return kClassInterrupted;
  if (syndrome_only) return pass ? kClassPass : kClassFail;
  if (pass && corrected > config.trust) return kClassUntrusted;
  return pass ? kClassPass : kClassFail;
}

LevelOffsets RefModel::stepOffsets(const Ladder& ladder, const JobModel& j) const {
  LevelOffsets offsets{};
  if (ladder.method == kMethodFirst) {
    if (ladder.hit) offsets = ladder.hit_offsets;
  } else if (ladder.method == kMethodTable) {
    const TableBank& bank = banks[j.bank];
    const LevelOffsets& row = bank.retry[j.request.page_type][ladder.table_step - 1];
    for (unsigned level : bank.pageLevels(j.request.page_type)) {
      const LevelMapEntry& map = bank.level_map[level];
      offsets[level] = int8_t(std::max(map.minimum, std::min(map.maximum, int(row[level]))));
    }
  }
  return offsets;
}

std::string RefModel::onRead(unsigned tag, const LevelOffsets& die_offsets) {
  JobModel* j = job(tag);
  if (!j) return "READ for a tag that is not live";
  const TableBank& bank = banks[j->bank];
  const std::vector<unsigned> levels = bank.pageLevels(j->request.page_type);
  std::vector<Ladder> kept;
  std::string why;
  for (Ladder ladder : j->ladders) {
    if (ladder.terminal) {
      if (why.empty())
        why = "READ after the ladder ended (" + std::string(statusName(ladder.status)) + ")";
      continue;
    }
    if (ladder.read_seen) {
      if (why.empty()) why = "second READ in one step";
      continue;
    }
    const LevelOffsets expected = stepOffsets(ladder, *j);
    bool same = true;
    for (unsigned level : levels) same &= expected[level] == die_offsets[level];
    if (!same) {
      if (why.empty()) {
        why = "READ at" + offsetsText(die_offsets, levels) + ", step expects" +
              offsetsText(expected, levels);
      }
      continue;
    }
    ladder.read_seen = true;
    ++ladder.reads;
    ladder.ran_method = ladder.method;
    ladder.ran_table_step = ladder.table_step;
    if (ladder.method == kMethodTable) {
      const LevelOffsets& row = bank.retry[j->request.page_type][ladder.table_step - 1];
      for (unsigned level : levels) ladder.clamp |= row[level] != expected[level];
    }
    kept.push_back(ladder);
  }
  if (kept.empty()) return why;
  j->ladders = kept;
  return "";
}

std::string RefModel::onDataOut(unsigned tag, unsigned mask, unsigned syndrome_mask,
                                unsigned step) {
  JobModel* j = job(tag);
  if (!j) return "DATA_OUT for a tag that is not live";
  if (int(step) <= j->last_step_number) {
    std::ostringstream text;
    text << "step number " << step << " does not advance past " << j->last_step_number;
    return text.str();
  }
  j->last_step_number = int(step);
  std::vector<Ladder> kept;
  std::string why;
  for (Ladder ladder : j->ladders) {
    if (!ladder.read_seen || ladder.data_out_seen) {
      if (why.empty()) why = "DATA_OUT without its READ";
      continue;
    }
    const unsigned expected_syndrome = ladder.failed_once ? ladder.passed : 0;
    if (mask != ladder.failing || syndrome_mask != expected_syndrome) {
      if (why.empty()) {
        std::ostringstream text;
        text << "DATA_OUT masks " << mask << "/" << syndrome_mask << ", expected " << ladder.failing
             << "/" << expected_syndrome;
        why = text.str();
      }
      continue;
    }
    ladder.data_out_seen = true;
    ladder.step_mask = mask | syndrome_mask;
    ladder.resolved = 0;
    ladder.erased = false;
    ladder.interrupted = false;
    kept.push_back(ladder);
  }
  if (kept.empty()) return why;
  j->ladders = kept;
  return "";
}

std::string RefModel::expectedDataOut(unsigned tag) const {
  auto it = jobs_.find(tag);
  if (it == jobs_.end()) return "none";
  std::ostringstream text;
  for (const Ladder& l : it->second.ladders) {
    text << "[method " << l.method << " table " << l.table_step << " failing " << l.failing
         << " passed " << l.passed << "]";
  }
  return text.str();
}

void RefModel::onDecode(unsigned tag, unsigned codeword, unsigned decode_class) {
  JobModel* j = job(tag);
  if (!j) return;
  const unsigned bit = 1u << codeword;
  for (Ladder& ladder : j->ladders) {
    if (!ladder.data_out_seen || !(ladder.step_mask & bit) || (ladder.resolved & bit)) continue;
    ladder.resolved |= bit;
    if (ladder.failing & bit) {
      switch (decode_class) {
        case kClassPass:
          ladder.passed |= bit;
          break;
        case kClassUntrusted:
          ladder.untrusted = true;
          break;
        case kClassErased:
          ladder.erased = true;
          break;
        case kClassInterrupted:
          ladder.interrupted = true;
          break;
        default:
          break;
      }
    }
    if (ladder.resolved == ladder.step_mask) advance(ladder, *j);
  }
}

void RefModel::advance(Ladder& ladder, const JobModel& j) const {
  ladder.failing &= ~ladder.passed;
  ladder.read_seen = false;
  ladder.data_out_seen = false;
  if (ladder.erased || ladder.interrupted) {
    ladder.terminal = true;
    ladder.status = ladder.erased ? kErased : kProgramInterrupted;
    return;
  }
  if (ladder.failing == 0) {
    ladder.terminal = true;
    ladder.status = kOk;
    ladder.pass_offsets = stepOffsets(ladder, j);
    return;
  }
  ladder.failed_once = true;
  const TableBank& bank = banks[j.bank];
  const unsigned steps = std::min(bank.length[j.request.page_type], config.step_budget);
  if (ladder.method == kMethodFirst && ladder.hit) {
    ladder.method = kMethodDefault;
  } else if (ladder.method == kMethodFirst || ladder.method == kMethodDefault) {
    if (steps >= 1) {
      ladder.method = kMethodTable;
      ladder.table_step = 1;
    } else {
      ladder.terminal = true;
      ladder.status = kUncorrectable;
    }
  } else if (ladder.method == kMethodTable && ladder.table_step < steps) {
    ++ladder.table_step;
  } else {
    ladder.terminal = true;
    ladder.status = kUncorrectable;
  }
}

// COMPLETION
bool RefModel::ladderMatches(const Ladder& l, const Completion& c, std::string& why) const {
  std::ostringstream text;
  if (!l.terminal) {
    text << "ladder still running (method " << l.method << ", table step " << l.table_step
         << ", failing " << l.failing << ")";
  } else if (c.status != l.status) {
    text << "status " << statusName(c.status) << ", expected " << statusName(l.status);
  } else if (c.pass != l.passed) {
    text << "pass mask " << c.pass << ", expected " << l.passed;
  } else if (c.method != l.method) {
    text << "method " << c.method << ", expected " << l.method;
  } else if (c.hit != l.hit) {
    text << "hit " << c.hit << ", expected " << l.hit;
  } else if (c.clamp != l.clamp) {
    text << "clamp " << c.clamp << ", expected " << l.clamp;
  } else if (c.untrusted != l.untrusted) {
    text << "untrusted " << c.untrusted << ", expected " << l.untrusted;
  } else if (c.reads != l.reads) {
    text << "read count " << c.reads << ", expected " << l.reads;
  } else if (c.table_step != l.table_step) {
    text << "table step " << c.table_step << ", expected " << l.table_step;
  } else {
    return true;
  }
  if (why.empty()) why = text.str();
  return false;
}

void RefModel::applyUpdate(const JobModel& j, const Ladder& l, uint64_t cycle) {
  if (!l.hit && l.method == kMethodFirst) return;  // healthy read, allocates nothing
  if (j.erased_after_lookup || block_generation_[{j.request.die, j.request.block}] != j.blkgen) {
    ++count[kCntUpdateDrop];
    return;
  }
  const ZoneKey key{j.request.die, j.request.block, j.zone};
  CacheEntry& entry = cache_[key];
  const bool existed = entry.written_cycle != 0 || entry.valid[0] || entry.valid[1] ||
                       entry.valid[2] || entry.valid[3];
  entry.had_previous = existed;
  entry.previous_offsets = entry.offsets;
  entry.previous_valid = entry.valid;
  if (!existed) {
    entry.valid.fill(false);
    entry.offsets = LevelOffsets{};
  }
  for (unsigned level : banks[j.bank].pageLevels(j.request.page_type)) {
    entry.offsets[level] = l.pass_offsets[level];
  }
  entry.valid[j.request.page_type] = true;
  entry.blkgen = j.blkgen;
  entry.written_cycle = cycle;
}

std::string RefModel::onCompletion(const Completion& c, uint64_t cycle, uint64_t usec) {
  JobModel* j = job(c.tag);
  if (!j) return "completion for a tag that is not live";
  std::string why;
  if (!c.reserved_clear) why = "reserved completion bits set";
  bool accepted = false;
  const Ladder* matched = nullptr;
  bool hit_possible = false;
  for (const Ladder& l : j->ladders) hit_possible |= l.hit == c.hit;

  switch (c.status) {
    case kOk:
    case kUncorrectable:
    case kErased:
    case kProgramInterrupted:
      if (j->op_fault || j->op_error) {
        why = std::string("completed ") + statusName(c.status) + " after an op fault of its own";
        break;
      }
      for (const Ladder& l : j->ladders) {
        if (ladderMatches(l, c, why)) {
          matched = &l;
          accepted = true;
          break;
        }
      }
      break;
    case kAborted:
      accepted = j->abort_seen && hit_possible;
      if (!accepted) why = j->abort_seen ? "hit bit differs" : "ABORTED without an abort";
      break;
    case kDeadline:
      accepted = usec + 2 >= j->deadline_usec && hit_possible;
      if (!accepted) {
        std::ostringstream text;
        text << "DEADLINE at " << usec << " us, deadline " << j->deadline_usec << " us";
        why = text.str();
      }
      break;
    case kOpTimeout:
      accepted = (j->op_fault || j->die_fault) && hit_possible;
      if (!accepted) why = "OP_TIMEOUT with no fault on its ops or die";
      break;
    case kOpError:
      accepted = j->op_error && hit_possible;
      if (!accepted) why = "OP_ERROR with no failed op";
      break;
    default:
      why = std::string("unexpected status ") + statusName(c.status);
      break;
  }
  if (accepted && !matched) {
    // The method field is the stage of the last step that ran, whatever the status
    bool consistent = false;
    bool comparable = false;
    for (const Ladder& l : j->ladders) {
      if (c.reads != l.reads || c.hit != l.hit) continue;
      comparable = true;
      // A step that was dispatched but whose READ never issued may count as run
      consistent |= c.method == l.method && c.table_step == l.table_step;
      if (l.reads == 0) {
        consistent |= c.method == kMethodNone || c.method == kMethodFirst;
      } else {
        consistent |= c.method == l.ran_method && c.table_step == l.ran_table_step;
      }
    }
    if (comparable && !consistent) {
      accepted = false;
      why = "method " + std::to_string(c.method) + " or table step " + std::to_string(c.table_step) +
            " is not the last step that ran";
    }
  }
  if (accepted && (c.pass & ~j->request.mask)) {
    accepted = false;
    why = "pass mask outside the request mask";
  }
  if (accepted && !c.reserved_clear) accepted = false;
  if (accepted && matched && c.status == kOk) applyUpdate(*j, *matched, cycle);
  ++count[kCntCompletions];
  if (!accepted) {
    std::ostringstream text;
    text << "tag " << c.tag << " " << statusName(c.status) << ": " << why;
    text << " | model " << expectedDataOut(c.tag);
    jobs_.erase(c.tag);
    return text.str();
  }
  jobs_.erase(c.tag);
  return "";
}

}  // namespace rrm_dv
