// =============================================================================
// cgn_model_dram.cpp
// Sparse byte-addressed DRAM shared by testbench and model
// =============================================================================

#include <array>
#include <cstring>
#include <memory>
#include <unordered_map>

#include "cgn_model.h"

namespace cgn {

namespace {

constexpr unsigned kPageBits = 12;
constexpr uint64_t kPageBytes = 1ull << kPageBits;
constexpr uint64_t kAddrMask = (1ull << 40) - 1;

using Page = std::array<uint8_t, kPageBytes>;

std::unordered_map<uint64_t, std::unique_ptr<Page>>& pages() {
  static std::unordered_map<uint64_t, std::unique_ptr<Page>> map;
  return map;
}

}  // namespace

void dram_clear() { pages().clear(); }

// Addresses wrap at 40 bits, as on the AXI port
void dram_read(uint64_t addr, uint8_t* data, size_t bytes) {
  for (size_t done = 0; done < bytes;) {
    uint64_t at = (addr + done) & kAddrMask;
    uint64_t offset = at & (kPageBytes - 1);
    size_t chunk = std::min<size_t>(bytes - done, kPageBytes - offset);
    auto found = pages().find(at >> kPageBits);
    if (found == pages().end()) {
      std::memset(data + done, 0, chunk);
    } else {
      std::memcpy(data + done, found->second->data() + offset, chunk);
    }
    done += chunk;
  }
}

void dram_write(uint64_t addr, const uint8_t* data, size_t bytes) {
  for (size_t done = 0; done < bytes;) {
    uint64_t at = (addr + done) & kAddrMask;
    uint64_t offset = at & (kPageBytes - 1);
    size_t chunk = std::min<size_t>(bytes - done, kPageBytes - offset);
    auto& page = pages()[at >> kPageBits];
    if (!page) {
      page.reset(new Page);
      page->fill(0);
    }
    std::memcpy(page->data() + offset, data + done, chunk);
    done += chunk;
  }
}

uint32_t dram_read32(uint64_t addr) {
  uint8_t bytes[4];
  dram_read(addr, bytes, 4);
  return uint32_t(bytes[0]) | uint32_t(bytes[1]) << 8 | uint32_t(bytes[2]) << 16 |
         uint32_t(bytes[3]) << 24;
}

void dram_write32(uint64_t addr, uint32_t value) {
  uint8_t bytes[4] = {uint8_t(value), uint8_t(value >> 8), uint8_t(value >> 16),
                      uint8_t(value >> 24)};
  dram_write(addr, bytes, 4);
}

}  // namespace cgn
