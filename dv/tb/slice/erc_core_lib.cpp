// =============================================================================
// erc_core_lib.cpp : DPI calls of the verilated core library
// =============================================================================

#include "Verc_core.h"
#include "svdpi.h"

#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <type_traits>

#ifndef ERC_CORE_STREAM
#error "ERC_CORE_STREAM must give the STREAM parameter the library was built with"
#endif

// The library is built with the core's default FT_BITS unless told otherwise
#ifndef ERC_CORE_FT_BITS
#define ERC_CORE_FT_BITS 3
#endif

namespace {

struct Core {
  explicit Core(const char* scope) : model(scope) {}
  Verc_core model;
  long long seq = 0;
  bool settled = false;
};

// ---------------------------------------------------------------------------
// Port copies
// ---------------------------------------------------------------------------
// Returns whether the port changed
template <typename T>
bool load(T& port, const svBitVecVal* value) {
  if (std::memcmp(&port, value, sizeof(T)) == 0) return false;
  std::memcpy(&port, value, sizeof(T));
  return true;
}

// The caller's vector has whole 32-bit words, so the bytes above the port's
// own storage are cleared.
template <typename T>
void store(svBitVecVal* value, const T& port) {
  std::memset(value, 0, (sizeof(T) + 3) / 4 * 4);
  std::memcpy(value, &port, sizeof(T));
}

// Outputs of the model, to compare
template <typename T>
using Port = std::remove_cv_t<std::remove_reference_t<T>>;

struct Outputs {
  Port<decltype(Verc_core::o_inj)> inj;
  Port<decltype(Verc_core::o_pcfg_rsp)> rsp;
  Port<decltype(Verc_core::o_req)> req;
  Port<decltype(Verc_core::o_word)> word;
  Port<decltype(Verc_core::o_st)> st;
  Port<decltype(Verc_core::o_hot)> hot;
  Port<decltype(Verc_core::o_stuck)> stuck;
};

bool operator==(const Outputs& a, const Outputs& b) {
  return a.inj == b.inj && a.rsp == b.rsp && a.req == b.req && a.word == b.word && a.st == b.st
         && a.hot == b.hot && a.stuck == b.stuck;
}

Outputs outputs_of(const Verc_core& model) {
  return {model.o_inj, model.o_pcfg_rsp, model.o_req, model.o_word, model.o_st, model.o_hot,
          model.o_stuck};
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

void* erc_core_lib_create(const char* scope, svBit stream, int ft_bits) {
  if (stream != ERC_CORE_STREAM) {
    std::fprintf(stderr, "%%Error: %s: core library built with STREAM=%d, instance has STREAM=%d\n",
                 scope, ERC_CORE_STREAM, static_cast<int>(stream));
    std::exit(EXIT_FAILURE);
  }
  if (ft_bits != ERC_CORE_FT_BITS) {
    std::fprintf(stderr, "%%Error: %s: core library built with FT_BITS=%d, instance has FT_BITS=%d\n",
                 scope, ERC_CORE_FT_BITS, ft_bits);
    std::exit(EXIT_FAILURE);
  }
  return new Core(scope);
}

// The wrapper's widths against the library's ports, in the wrapper's order
void erc_core_lib_port(void* handle, int port, int bits) {
  const Verc_core& model = static_cast<Core*>(handle)->model;
  const std::size_t sizes[] = {
      sizeof(model.i_clk),  sizeof(model.i_rst_n), sizeof(model.i_ccol),
      sizeof(model.i_crow), sizeof(model.i_disc),  sizeof(model.i_ft),
      sizeof(model.i_ts),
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
                              const svBitVecVal* ft, const svBitVecVal* ts, const svBitVecVal* bcast,
                              const svBitVecVal* pcfg) {
  Core* core = static_cast<Core*>(handle);
  Verc_core& model = core->model;
  bool changed = model.i_rst_n != rst_n;
  model.i_rst_n = rst_n;
  changed |= load(model.i_ccol, ccol);
  changed |= load(model.i_crow, crow);
  changed |= load(model.i_disc, disc);
  changed |= load(model.i_ft, ft);
  changed |= load(model.i_ts, ts);
  changed |= load(model.i_bcast, bcast);
  changed |= load(model.i_pcfg, pcfg);

  // The simulator calls whenever an input may have changed, and the model is
  // evaluated only where one did.
  if (changed || !core->settled) model.eval();
  core->settled = true;
  return core->seq++;
}

// The stand-in relies on no output following the grant within a cycle, so
// every change of the grant is evaluated at once and must leave the outputs.
void erc_core_lib_grant(void* handle, const svBitVecVal* gnt) {
  Verc_core& model = static_cast<Core*>(handle)->model;
  if (std::memcmp(&model.i_gnt, gnt, sizeof(model.i_gnt)) == 0) return;
  const Outputs before = outputs_of(model);
  load(model.i_gnt, gnt);
  model.eval();
  if (!(outputs_of(model) == before)) {
    std::fprintf(stderr, "%%Error: %s: an output of erc_core follows i_gnt within the cycle\n",
                 model.hierName());
    std::exit(EXIT_FAILURE);
  }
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
