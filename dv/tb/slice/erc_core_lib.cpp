// =============================================================================
// erc_core_lib.cpp : DPI calls of the verilated core library
// =============================================================================

#include "Verc_core.h"
#include "svdpi.h"

#include <cstdio>
#include <cstdlib>
#include <cstring>

#ifndef ERC_CORE_STREAM
#error "ERC_CORE_STREAM must give the STREAM parameter the library was built with"
#endif

namespace {

struct Core {
  explicit Core(const char* scope) : model(scope) {}
  Verc_core model;
  long long seq = 0;
};

// ---------------------------------------------------------------------------
// Port copies
// ---------------------------------------------------------------------------
template <typename T>
void load(T& port, const svBitVecVal* value) {
  std::memcpy(&port, value, sizeof(T));
}

// The caller's vector has whole 32-bit words, so the bytes above the port's
// own storage are cleared.
template <typename T>
void store(svBitVecVal* value, const T& port) {
  std::memset(value, 0, (sizeof(T) + 3) / 4 * 4);
  std::memcpy(value, &port, sizeof(T));
}

// Storage Verilator gives a port of this many bits
std::size_t storage(int bits) {
  if (bits <= 8) return 1;
  if (bits <= 16) return 2;
  if (bits <= 32) return 4;
  if (bits <= 64) return 8;
  return static_cast<std::size_t>((bits + 31) / 32 * 4);
}

}  // namespace

extern "C" {

void* erc_core_lib_create(const char* scope, svBit stream) {
  if (stream != ERC_CORE_STREAM) {
    std::fprintf(stderr, "%%Error: %s: core library built with STREAM=%d, instance has STREAM=%d\n",
                 scope, ERC_CORE_STREAM, static_cast<int>(stream));
    std::exit(EXIT_FAILURE);
  }
  return new Core(scope);
}

// The wrapper's widths against the library's ports, in the wrapper's order
void erc_core_lib_port(void* handle, int port, int bits) {
  const Verc_core& model = static_cast<Core*>(handle)->model;
  const std::size_t sizes[] = {
      sizeof(model.i_clk),  sizeof(model.i_rst_n), sizeof(model.i_ccol),
      sizeof(model.i_crow), sizeof(model.i_disc),  sizeof(model.i_ts),
      sizeof(model.i_bcast), sizeof(model.i_pcfg), sizeof(model.i_gnt),
      sizeof(model.o_inj),  sizeof(model.o_pcfg_rsp), sizeof(model.o_req),
      sizeof(model.o_word), sizeof(model.o_st),    sizeof(model.o_hot),
      sizeof(model.o_stuck),
  };
  const int ports = static_cast<int>(sizeof(sizes) / sizeof(sizes[0]));
  if (port < 0 || port >= ports || sizes[port] != storage(bits)) {
    std::fprintf(stderr, "%%Error: %s: port %d of %d bits does not match the core library\n",
                 model.hierName(), port, bits);
    std::exit(EXIT_FAILURE);
  }
}

long long erc_core_lib_inputs(void* handle, svBit rst_n, const svBitVecVal* ccol,
                              const svBitVecVal* crow, const svBitVecVal* disc,
                              const svBitVecVal* ts, const svBitVecVal* bcast,
                              const svBitVecVal* pcfg) {
  Core* core = static_cast<Core*>(handle);
  Verc_core& model = core->model;
  model.i_rst_n = rst_n;
  load(model.i_ccol, ccol);
  load(model.i_crow, crow);
  load(model.i_disc, disc);
  load(model.i_ts, ts);
  load(model.i_bcast, bcast);
  load(model.i_pcfg, pcfg);
  model.eval();
  return core->seq++;
}

// No evaluation, because no output depends on the grant. The next clock
// call evaluates the model with it.
void erc_core_lib_grant(void* handle, const svBitVecVal* gnt) {
  load(static_cast<Core*>(handle)->model.i_gnt, gnt);
}

long long erc_core_lib_clock(void* handle, svBit clk) {
  Core* core = static_cast<Core*>(handle);
  core->model.i_clk = clk;
  core->model.eval();
  return core->seq++;
}

void erc_core_lib_outputs(void* handle, svBitVecVal* inj, svBitVecVal* rsp, svBitVecVal* req,
                          svBitVecVal* word, svBitVecVal* st, svBitVecVal* hot,
                          svBitVecVal* stuck) {
  const Verc_core& model = static_cast<Core*>(handle)->model;
  store(inj, model.o_inj);
  store(rsp, model.o_pcfg_rsp);
  store(req, model.o_req);
  store(word, model.o_word);
  store(st, model.o_st);
  store(hot, model.o_hot);
  store(stuck, model.o_stuck);
}

void erc_core_lib_final(void* handle) {
  Core* core = static_cast<Core*>(handle);
  core->model.final();
  delete core;
}

}  // extern "C"
