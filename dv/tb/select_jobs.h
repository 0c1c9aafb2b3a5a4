#pragma once

#include <cstdint>
#include <functional>
#include <vector>

#include "ldm_select.h"
#include "ldm_unpack.h"
#include "scenario.h"

// SELECTION TABLE AND DESCRIPTOR
struct SelectShape {
  uint32_t number = 0;
  uint32_t base = 0;
  uint32_t snap = 0;
  uint32_t rows = 0;
  uint32_t dim = 0;
  uint32_t stride = 0;
  uint32_t frac = 8;
};

inline void write_select_shape(Bench& bench, const SelectShape& table) {
  uint32_t at = kTdescBase + table.number * ldm::kDescBytes;
  for (uint32_t i = 0; i < 16; i++) bench.poke32(at + 4 * i, 0);
  bench.poke32(at + 0, table.base);
  bench.poke32(at + 4, table.rows);
  bench.poke32(at + 8, table.dim | (table.frac << 8));
  bench.poke32(at + 12, table.stride);
  bench.poke32(at + 16, table.snap);
}

inline void select_words(const ldm::select::Job& job, bool irq, uint32_t words[16]) {
  for (int i = 0; i < 16; i++) words[i] = 0;
  words[0] = ldm::control_word(ldm::kOpSelectPack, job.table, irq, 0, job.raw);
  words[2] = job.first;
  words[3] = job.count;
  words[4] = job.k;
  words[5] = job.res_in;
  words[6] = job.res_out;
  words[7] = job.round;
  words[8] = job.payload;
}

inline void write_select_job(Bench& bench, uint32_t index, const ldm::select::Job& job, bool irq = true) {
  uint32_t words[16];
  select_words(job, irq, words);
  write_descriptor(bench, index, words);
}

// Element i of the region: its current value, snapshot and residual-in word.
inline void poke_element(Bench& bench, const SelectShape& table, const ldm::select::Job& job, uint32_t i,
                         int16_t cur, int16_t snap, int32_t res) {
  uint32_t flat = job.first + i;
  uint32_t offset = (flat / table.dim) * table.stride + 2 * (flat % table.dim);
  bench.poke16(table.base + offset, static_cast<uint16_t>(cur));
  bench.poke16(table.snap + offset, static_cast<uint16_t>(snap));
  bench.poke32(job.res_in + 4 * i, static_cast<uint32_t>(res));
}

// UPLOAD RING
// The registers take these writes only while the ring is disabled or halted.
struct UploadSetup {
  uint32_t base = 0;
  uint32_t slot = 1048;
  uint32_t count_log2 = 4;
  uint32_t paddr = 0;
};

inline void configure_upload_ring(Bench& bench, const UploadSetup& ring) {
  bench.reg_write(ldm::kRegUpqBase, ring.base);
  bench.reg_write(ldm::kRegUpqSlot, ring.slot);
  bench.reg_write(ldm::kRegUpqCount, ring.count_log2);
  bench.reg_write(ldm::kRegUpqPaddr, ring.paddr);
}

inline uint32_t upload_slot(const UploadSetup& ring, uint32_t number) {
  return ring.base + (number & ((1u << ring.count_log2) - 1)) * ring.slot;
}

// The model's plan of a SELECT_PACK as written in the model's memory image.
inline ldm::select::Result select_plan(Bench& bench, const ldm::select::Job& job) {
  uint32_t words[16];
  select_words(job, true, words);
  uint32_t tdesc[16];
  for (int i = 0; i < 16; i++) tdesc[i] = bench.model.mem.read32(kTdescBase + job.table * ldm::kDescBytes + 4 * i);
  return ldm::select::plan(bench.model.mem, words, tdesc, bench.model.regs.upq_slot, false);
}
