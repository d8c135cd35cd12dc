// =============================================================================
// column_bench.cpp : speed of the Verilator column library alone
// =============================================================================

// Build the library as the column_model recipe of the Makefile does, then
//   g++ -O2 -I$ROOT/include -I$ROOT/include/vltstd scripts/column_bench.cpp \
//       DIR/liboq_column_lib.a -lpthread -o column_bench
//   ./column_bench [BX_CYCLES] [GROUPS_PER_BX]
// with ROOT from `verilator --getenv VERILATOR_ROOT`. The column has 64
// stations. The calls per bx cycle follow the generated SystemVerilog wrapper:
// inputs, rising edge, new discriminator levels, falling edge.

#include "svdpi.h"

#include <chrono>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <ctime>
#include <vector>

extern "C" {
void* oq_column_lib_protectlib_create(const char* scope);
long long oq_column_lib_protectlib_combo_update(
    void* handle, svLogic rst_n, svLogic test_pulse, svLogic cfg_we,
    const svLogicVecVal* cfg_station, const svLogicVecVal* scrub_station, svLogic* bus_valid,
    svLogicVecVal* upset_inc, const svLogicVecVal* crossing, svLogicVecVal* lost_hits,
    const svLogicVecVal* discriminator, const svLogicVecVal* cfg_data, svLogicVecVal* cfg_rdata,
    svLogicVecVal* bus_packet);
long long oq_column_lib_protectlib_seq_update(void* handle, svLogic clk, svLogic* bus_valid,
                                              svLogicVecVal* upset_inc, svLogicVecVal* lost_hits,
                                              svLogicVecVal* cfg_rdata, svLogicVecVal* bus_packet);
void oq_column_lib_protectlib_final(void* handle);
}

namespace {

constexpr int STATIONS = 64;
constexpr int SP_PIXELS = 16;
constexpr int PIXELS = STATIONS * SP_PIXELS;
constexpr int WORDS = PIXELS / 32;
constexpr int RESET_BX = 10;
constexpr int START_BX = 20;
constexpr int TOT_MAX = 15;
constexpr int GROUP_MAX = 4;

// Fixed-seed xorshift, so that every library sees the same pattern
uint64_t state = 0x9e3779b97f4a7c15ull;

uint64_t draw() {
  state ^= state << 13;
  state ^= state >> 7;
  state ^= state << 17;
  return state;
}

double seconds(const timespec& from, const timespec& to) {
  return (to.tv_sec - from.tv_sec) + (to.tv_nsec - from.tv_nsec) * 1e-9;
}

}  // namespace

int main(int argc, char** argv) {
  const int cycles = argc > 1 ? atoi(argv[1]) : 2000;
  const double rate = argc > 2 ? atof(argv[2]) : 0.25;

  void* column = oq_column_lib_protectlib_create("column_bench.u_column");
  svLogicVecVal cfg_station[1] = {};
  svLogicVecVal scrub_station[1] = {};
  svLogicVecVal crossing[1] = {};
  svLogicVecVal discriminator[WORDS] = {};
  svLogicVecVal cfg_data[1] = {};
  svLogicVecVal upset_inc[1];
  svLogicVecVal lost_hits[1];
  svLogicVecVal cfg_rdata[1];
  svLogicVecVal bus_packet[4];
  svLogic bus_valid;
  std::vector<int> high_left(PIXELS, 0);
  long long packets = 0;
  long long lost = 0;

  auto bx_cycle = [&](int bx, bool rst_n, bool counted) {
    scrub_station[0].aval = bx % STATIONS;
    crossing[0].aval = bx & 0x3fff;
    oq_column_lib_protectlib_combo_update(column, rst_n, 0, 0, cfg_station, scrub_station,
                                          &bus_valid, upset_inc, crossing, lost_hits,
                                          discriminator, cfg_data, cfg_rdata, bus_packet);
    oq_column_lib_protectlib_seq_update(column, 1, &bus_valid, upset_inc, lost_hits, cfg_rdata,
                                        bus_packet);
    if (counted) {
      packets += bus_valid;
      lost += lost_hits[0].aval;
    }

    // Groups of one to four pixels in one super-pixel
    if (rate > 0 && (draw() % 1000000) < rate * 1000000) {
      const int station = draw() % STATIONS;
      const int size = 1 + draw() % GROUP_MAX;
      for (int k = 0; k < size; k++) {
        const int pixel = station * SP_PIXELS + draw() % SP_PIXELS;
        if (high_left[pixel] == 0) high_left[pixel] = 1 + draw() % TOT_MAX;
      }
    }
    for (int word = 0; word < WORDS; word++) discriminator[word].aval = 0;
    for (int pixel = 0; pixel < PIXELS; pixel++) {
      if (high_left[pixel] > 0) {
        discriminator[pixel / 32].aval |= 1u << (pixel % 32);
        high_left[pixel]--;
      }
    }

    oq_column_lib_protectlib_combo_update(column, rst_n, 0, 0, cfg_station, scrub_station,
                                          &bus_valid, upset_inc, crossing, lost_hits,
                                          discriminator, cfg_data, cfg_rdata, bus_packet);
    oq_column_lib_protectlib_seq_update(column, 0, &bus_valid, upset_inc, lost_hits, cfg_rdata,
                                        bus_packet);
  };

  for (int bx = 0; bx < START_BX; bx++) bx_cycle(bx, bx >= RESET_BX, false);

  timespec cpu_start;
  timespec cpu_end;
  clock_gettime(CLOCK_PROCESS_CPUTIME_ID, &cpu_start);
  const auto wall_start = std::chrono::steady_clock::now();
  for (int bx = START_BX; bx < START_BX + cycles; bx++) bx_cycle(bx, true, true);
  const double wall =
      std::chrono::duration<double>(std::chrono::steady_clock::now() - wall_start).count();
  clock_gettime(CLOCK_PROCESS_CPUTIME_ID, &cpu_end);

  // CPU time is the figure to compare on a shared machine
  printf("groups per bx %.3f: %d bx, cpu %.1f us/bx, wall %.1f us/bx, %lld packets, %lld lost\n",
         rate, cycles, seconds(cpu_start, cpu_end) * 1e6 / cycles, wall * 1e6 / cycles, packets,
         lost);
  oq_column_lib_protectlib_final(column);
  return 0;
}
