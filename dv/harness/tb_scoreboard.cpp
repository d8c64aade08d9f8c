// ============================================================================
// tb_scoreboard.cpp : egress order and content checker
// ============================================================================
#include "tb_scoreboard.h"

#include <algorithm>

namespace tb {

static std::tuple<int, int, int, int> flow_of(const Expected& expected) {
  return std::make_tuple(expected.egress, expected.ingress, expected.cls, expected.handle);
}

void Scoreboard::expect(const Expected& expected) {
  CopyKey key{expected.id, expected.egress};
  if (expected_.count(key)) throw Failure(format("testbench: frame id %u sent twice", expected.id));
  expected_[key] = expected;
  flows_[flow_of(expected)].push_back(expected.id);

  // A cut-through copy can be aborted before its frame has fully arrived.
  auto early = early_aborts_.find(key);
  if (early != early_aborts_.end()) {
    std::pair<bool, Frame> seen = early->second;
    early_aborts_.erase(early);
    observe(expected.egress, seen.first, seen.second);
  }
}

void Scoreboard::remove_from_flow(const Expected& expected) {
  auto& queue = flows_[flow_of(expected)];
  queue.erase(std::remove(queue.begin(), queue.end(), expected.id), queue.end());
}

size_t Scoreboard::pending_required() const {
  size_t required = 0;
  for (const auto& item : expected_)
    if (!item.second.droppable && !item.second.bad && !item.second.discard) required++;
  return required;
}

// ----------------------------------------------------------------------------
// One frame seen at egress
// ----------------------------------------------------------------------------
void Scoreboard::observe(int port, bool express, const Frame& frame) {
  const char* channel = express ? "express" : "preemptable";
  uint32_t    id      = 0;
  if (!find_id(frame.bytes, id))
    throw Failure(format("port %d %s: unexpected frame of %zu bytes%s without a test id, cycles %llu-%llu (%s...)",
                         port, channel, frame.bytes.size(), frame.fcs_error ? " with tuser" : "",
                         (unsigned long long)frame.first_cycle, (unsigned long long)frame.last_cycle,
                         hex_bytes(frame.bytes, 0, 24).c_str()));

  CopyKey key{id, port};
  auto    found = expected_.find(key);
  if (found == expected_.end()) {
    if (skipped_.count(key))
      throw Failure(format("port %d: frame id %u arrived after a later frame of its flow (order)", port, id));
    if (voided_ids_.count(id))
      throw Failure(format("port %d: frame id %u from before reset delivered after reset", port, id));
    if (frame.fcs_error && !early_aborts_.count(key)) {
      early_aborts_[key] = std::make_pair(express, frame);
      return;
    }
    throw Failure(format("port %d %s: unexpected frame id %u (%zu bytes, misrouted or duplicate)", port, channel,
                         id, frame.bytes.size()));
  }
  Expected expected = found->second;

  // aborted copy
  if (frame.fcs_error) {
    if (!expected.abortable)
      throw Failure(format("port %d: frame id %u from port %d aborted (tuser) although %s", port, id,
                           expected.ingress,
                           expected.bad ? "it could not be cut through" : "it is good"));
    size_t compare = std::min<size_t>(12, std::min(frame.bytes.size(), expected.bytes.size()));
    if (!std::equal(frame.bytes.begin(), frame.bytes.begin() + compare, expected.bytes.begin()))
      throw Failure(format("port %d: aborted frame id %u has a wrong header", port, id));
    aborted++;
    aborts_per_port[port]++;
    remove_from_flow(expected);
    expected_.erase(found);
    return;
  }
  if (expected.bad)
    throw Failure(format("port %d: frame id %u from port %d has a receive error but left as good", port, id,
                         expected.ingress));

  // A copy above QMAX_SDU that leaves whole is counted here and fails the
  // test at its end, so that the test can report its figures first.
  if (expected.discard) {
    if (discard_leaks++ == 0)
      first_discard_leak = format("port %d: frame id %u of class %d from port %d left whole (%zu bytes), above "
                                  "QMAX_SDU of its class",
                                  port, id, expected.cls, expected.ingress, frame.bytes.size());
    delivered_per_port[port]++;
    octets_per_port[port] += frame.bytes.size();
    remove_from_flow(expected);
    expected_.erase(found);
    return;
  }

  // content, or its alternate form when the model allows one
  if (frame.bytes != expected.bytes && (expected.alternate.empty() || frame.bytes != expected.alternate)) {
    size_t diff = 0;
    while (diff < frame.bytes.size() && diff < expected.bytes.size() && frame.bytes[diff] == expected.bytes[diff])
      diff++;
    throw Failure(format("port %d: frame id %u from port %d differs at byte %zu (seen %zu bytes %s..., expected "
                         "%zu bytes %s...)",
                         port, id, expected.ingress, diff, frame.bytes.size(),
                         hex_bytes(frame.bytes, diff, 8).c_str(), expected.bytes.size(),
                         hex_bytes(expected.bytes, diff, 8).c_str()));
  }
  if (express != expected.express)
    throw Failure(format("port %d: frame id %u left on the %s channel", port, id, channel));

  // order within the flow
  auto& queue = flows_[flow_of(expected)];
  while (!queue.empty() && queue.front() != id) {
    CopyKey   ahead_key{queue.front(), port};
    Expected& ahead = expected_[ahead_key];
    if (!ahead.droppable && !ahead.bad && !ahead.discard)
      throw Failure(format("port %d: frame id %u left before frame id %u of the same flow from port %d class %d "
                           "(loss or reorder)",
                           port, id, ahead.id, expected.ingress, expected.cls));
    if (ahead.discard) {
      discarded++;
    } else {
      dropped++;
      dropped_per_class[ahead.cls]++;
    }
    skipped_.insert(ahead_key);
    expected_.erase(ahead_key);
    queue.pop_front();
  }
  if (!queue.empty()) queue.pop_front();

  delivered++;
  delivered_per_port[port]++;
  octets_per_port[port] += frame.bytes.size();
  int rate = fast_port(expected.ingress) ? 0 : 1;
  first_beat[rate].add(frame.first_cycle - expected.rx_first);
  first_beat_from[expected.ingress].add(frame.first_cycle - expected.rx_first);
  last_beat[rate].add(frame.last_cycle - expected.rx_last);
  expected_.erase(found);
}

// ----------------------------------------------------------------------------
// Reset and end of test
// ----------------------------------------------------------------------------
void Scoreboard::void_pending() {
  for (const auto& item : expected_) voided_ids_.insert(item.first.first);
  voided += expected_.size();
  expected_.clear();
  flows_.clear();
  early_aborts_.clear();
}

void Scoreboard::finish() {
  if (!early_aborts_.empty()) {
    const auto& first = *early_aborts_.begin();
    throw Failure(format("port %d: unexpected aborted frame id %u (%zu copies never expected)", first.first.second,
                         first.first.first, early_aborts_.size()));
  }
  if (discard_leaks)
    throw Failure(format("%llu copies above QMAX_SDU left whole, first: %s", (unsigned long long)discard_leaks,
                         first_discard_leak.c_str()));
  std::string lost;
  size_t      lost_count = 0;
  for (const auto& item : expected_) {
    const Expected& expected = item.second;
    if (expected.discard) {
      discarded++;
      continue;
    }
    if (expected.droppable || expected.bad) {
      dropped++;
      dropped_per_class[expected.cls]++;
      continue;
    }
    if (lost_count++ < 4)
      lost += format(" id %u (port %d to %d, class %d, %zu bytes)", expected.id, expected.ingress, expected.egress,
                     expected.cls, expected.bytes.size());
  }
  expected_.clear();
  flows_.clear();
  if (lost_count) throw Failure(format("%zu frames lost:%s", lost_count, lost.c_str()));
}

}  // namespace tb
