// ============================================================================
// ut_regcheck.h : register map and AXI4-Lite port cases
// ============================================================================
#pragma once

#include <cstdint>
#include <functional>
#include <string>

#include "ut_axil.h"

// What the cases need from the harness. Every access goes through the pipe,
// whose handshakes the harness also passes to the model.
struct RegCheckHost {
  std::function<void(std::function<bool()>)> step;
  std::function<uint64_t()> cycle;
  std::function<void(const std::string&)> fail;
  std::function<uint32_t()> random;
  AxilPipe* pipe = nullptr;
};

// Every register of the global window and of strategy window `strat`:
// reset values, read-only and reserved bits, write strobes, aliasing and
// the registers whose writes act.
void regcheck_map(RegCheckHost& host, int strat);

// Reads issued back to back, several outstanding, with RREADY held low
// across responses.
void regcheck_read_pipeline(RegCheckHost& host, int strat, bool hold_rready);

// Writes and reads of one window in the same cycles, also on one address,
// with BREADY and RREADY held low at random.
void regcheck_mixed(RegCheckHost& host, int strat);

// Counter reads back to back while traffic runs.
void regcheck_counters(RegCheckHost& host, int strat, int rounds);

// Protocol faults of the pipe and its figures, at the end of a run.
void regcheck_report(RegCheckHost& host, bool need_reads);
