#pragma once

#include <array>
#include <cstdint>
#include <map>
#include <memory>
#include <string>
#include <vector>

namespace kb {

// an address range that a test hands to the block, such as a tensor or the ring
struct Region {
  uint64_t low;
  uint64_t high;
  std::string name;
};

// byte-addressed 40-bit memory held in 4 KiB pages; a byte never written reads
// a fixed hash of its address, so a read of uninitialized data is visible
class Memory {
 public:
  static constexpr uint64_t kPageBytes = 4096;
  static constexpr uint64_t kAddressMask = (1ull << 40) - 1;

  Memory() = default;
  Memory(const Memory& other) { *this = other; }
  Memory& operator=(const Memory& other);

  uint8_t read8(uint64_t address) const;
  void write8(uint64_t address, uint8_t value);

  void read(uint64_t address, void* data, uint64_t bytes) const;
  void write(uint64_t address, const void* data, uint64_t bytes);

  uint16_t read16(uint64_t address) const;
  uint32_t read32(uint64_t address) const;
  uint64_t read64(uint64_t address) const;
  void write16(uint64_t address, uint16_t value);
  void write32(uint64_t address, uint32_t value);
  void write64(uint64_t address, uint64_t value);

  static uint8_t background(uint64_t address);

  // first differing address in [low, high), or false when equal
  bool first_difference(const Memory& other, uint64_t* address) const;
  bool first_difference_in(const Memory& other, uint64_t low, uint64_t high,
                           uint64_t* address) const;

  void clear() { pages_.clear(); }
  size_t pages() const { return pages_.size(); }

  // declared regions; the testbench fails every access by the block outside them
  void declare(uint64_t low, uint64_t bytes, const std::string& name);
  const std::vector<Region>& regions() const { return regions_; }
  // some byte of [low, high) lies in a region
  bool touches_region(uint64_t low, uint64_t high) const;
  // every byte of [low, high) lies in a region
  bool inside_regions(uint64_t low, uint64_t high) const;
  // the declared region closest to [low, high) and the distance to it, for messages
  std::string nearest_region(uint64_t low, uint64_t high) const;
  // index of the region holding address, or -1
  int region_of(uint64_t address) const;

 private:
  using Page = std::array<uint8_t, kPageBytes>;

  Page& page_for_write(uint64_t address);
  const Page* page_for_read(uint64_t address) const;

  std::map<uint64_t, std::unique_ptr<Page>> pages_;
  std::vector<Region> regions_;
  // union of the regions as disjoint ranges, low to high
  std::map<uint64_t, uint64_t> covered_;
};

}  // namespace kb
