// Exhaustive search of the arbiter pair's reachable states, cg_en free in every cycle and each
// channel as the specification describes it, for the exact worst request-to-grant and abort-to-idle
// waits.
#ifndef LATENCY_SEARCH_H
#define LATENCY_SEARCH_H

#include <cstdint>
#include <string>

struct SearchCorner {
  unsigned nreq;
  unsigned gate_div;
  unsigned burst_max;
  unsigned wait_states = 0;  // W: wait states in one tenure
  bool cg_free = true;       // cg_en free every cycle; false: high from reset on
};

struct SearchResult {
  bool decided = false;     // false: the state cap was reached, or the search found no bound
  std::string failure;      // why the search could not decide, or a property it saw broken
  uint64_t states = 0;      // reachable states of pair and channels
  uint64_t edges = 0;       // distinct transitions between them
  int64_t request_to_grant = -1;
  int64_t abort_to_idle = -1;
  unsigned request_to_grant_requester = 0;
  unsigned abort_to_idle_requester = 0;
};

// Walks every state reachable from reset, cg_en free or held high as the corner says; gives up
// once more than max_states states are found.
SearchResult search_latency(const SearchCorner& corner, uint64_t max_states);

#endif
