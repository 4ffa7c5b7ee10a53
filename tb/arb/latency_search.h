// Exhaustive search of the arbiter pair's reachable states, with each channel as the specification
// describes it at a zero-wait slave, for the exact worst request-to-grant and abort-to-idle waits.
#ifndef LATENCY_SEARCH_H
#define LATENCY_SEARCH_H

#include <cstdint>
#include <string>

struct SearchCorner {
  unsigned nreq;
  unsigned gate_div;
  unsigned burst_max;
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

// Walks every state reachable from reset with cg_en high; gives up once more than max_states
// states are found.
SearchResult search_latency(const SearchCorner& corner, uint64_t max_states);

#endif
