#include "memory.h"

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <cstring>
#include <iterator>

namespace kb {

Memory& Memory::operator=(const Memory& other) {
  if (this == &other) return *this;
  pages_.clear();
  for (const auto& [number, page] : other.pages_) pages_[number] = std::make_unique<Page>(*page);
  regions_ = other.regions_;
  covered_ = other.covered_;
  return *this;
}

uint8_t Memory::background(uint64_t address) {
  uint64_t mixed = (address & kAddressMask) * 0x9e3779b97f4a7c15ull;
  mixed ^= mixed >> 29;
  mixed *= 0xbf58476d1ce4e5b9ull;
  return static_cast<uint8_t>(mixed >> 56);
}

Memory::Page& Memory::page_for_write(uint64_t address) {
  const uint64_t number = (address & kAddressMask) / kPageBytes;
  auto found = pages_.find(number);
  if (found != pages_.end()) return *found->second;
  auto page = std::make_unique<Page>();
  for (uint64_t offset = 0; offset < kPageBytes; ++offset)
    (*page)[offset] = background(number * kPageBytes + offset);
  Page& reference = *page;
  pages_.emplace(number, std::move(page));
  return reference;
}

const Memory::Page* Memory::page_for_read(uint64_t address) const {
  auto found = pages_.find((address & kAddressMask) / kPageBytes);
  return found == pages_.end() ? nullptr : found->second.get();
}

uint8_t Memory::read8(uint64_t address) const {
  const Page* page = page_for_read(address);
  if (page == nullptr) return background(address);
  return (*page)[address % kPageBytes];
}

void Memory::write8(uint64_t address, uint8_t value) {
  page_for_write(address)[address % kPageBytes] = value;
}

void Memory::read(uint64_t address, void* data, uint64_t bytes) const {
  auto* out = static_cast<uint8_t*>(data);
  for (uint64_t index = 0; index < bytes; ++index) out[index] = read8(address + index);
}

void Memory::write(uint64_t address, const void* data, uint64_t bytes) {
  const auto* in = static_cast<const uint8_t*>(data);
  for (uint64_t index = 0; index < bytes; ++index) write8(address + index, in[index]);
}

uint16_t Memory::read16(uint64_t address) const {
  return static_cast<uint16_t>(read8(address) | (read8(address + 1) << 8));
}

uint32_t Memory::read32(uint64_t address) const {
  return static_cast<uint32_t>(read16(address)) | (static_cast<uint32_t>(read16(address + 2)) << 16);
}

uint64_t Memory::read64(uint64_t address) const {
  return static_cast<uint64_t>(read32(address)) | (static_cast<uint64_t>(read32(address + 4)) << 32);
}

void Memory::write16(uint64_t address, uint16_t value) {
  write8(address, static_cast<uint8_t>(value));
  write8(address + 1, static_cast<uint8_t>(value >> 8));
}

void Memory::write32(uint64_t address, uint32_t value) {
  write16(address, static_cast<uint16_t>(value));
  write16(address + 2, static_cast<uint16_t>(value >> 16));
}

void Memory::write64(uint64_t address, uint64_t value) {
  write32(address, static_cast<uint32_t>(value));
  write32(address + 4, static_cast<uint32_t>(value >> 32));
}

bool Memory::first_difference(const Memory& other, uint64_t* address) const {
  return first_difference_in(other, 0, kAddressMask + 1, address);
}

bool Memory::first_difference_in(const Memory& other, uint64_t low, uint64_t high,
                                 uint64_t* address) const {
  // only pages present in either image can differ
  std::map<uint64_t, bool> numbers;
  for (const auto& entry : pages_) numbers[entry.first] = true;
  for (const auto& entry : other.pages_) numbers[entry.first] = true;
  for (const auto& entry : numbers) {
    const uint64_t base = entry.first * kPageBytes;
    if (base + kPageBytes <= low || base >= high) continue;
    const Page* mine = page_for_read(base);
    const Page* theirs = other.page_for_read(base);
    if (mine != nullptr && theirs != nullptr &&
        std::memcmp(mine->data(), theirs->data(), kPageBytes) == 0)
      continue;
    for (uint64_t offset = 0; offset < kPageBytes; ++offset) {
      const uint64_t at = base + offset;
      if (at < low || at >= high) continue;
      if (read8(at) != other.read8(at)) {
        *address = at;
        return true;
      }
    }
  }
  return false;
}

void Memory::declare(uint64_t low, uint64_t bytes, const std::string& name) {
  if (bytes == 0) return;
  uint64_t start = low & kAddressMask;
  uint64_t end = start + bytes;
  regions_.push_back({start, end, name});

  // merge with every covered range that overlaps or touches the new one
  auto next = covered_.upper_bound(start);
  if (next != covered_.begin()) {
    auto previous = std::prev(next);
    if (previous->second >= start) {
      start = previous->first;
      end = std::max(end, previous->second);
      covered_.erase(previous);
    }
  }
  for (next = covered_.lower_bound(start); next != covered_.end() && next->first <= end;) {
    end = std::max(end, next->second);
    next = covered_.erase(next);
  }
  covered_[start] = end;
}

bool Memory::touches_region(uint64_t low, uint64_t high) const {
  auto next = covered_.upper_bound(low);
  if (next != covered_.end() && next->first < high) return true;
  if (next == covered_.begin()) return false;
  return std::prev(next)->second > low;
}

bool Memory::inside_regions(uint64_t low, uint64_t high) const {
  auto next = covered_.upper_bound(low);
  if (next == covered_.begin()) return false;
  return std::prev(next)->second >= high;
}

int Memory::region_of(uint64_t address) const {
  // later declarations win, so a test can carve a buffer into named parts
  for (size_t index = regions_.size(); index-- > 0;)
    if (address >= regions_[index].low && address < regions_[index].high) return static_cast<int>(index);
  return -1;
}

std::string Memory::nearest_region(uint64_t low, uint64_t high) const {
  if (regions_.empty()) return "no region declared";
  const Region* best = nullptr;
  uint64_t best_distance = ~0ull;
  bool after = false;
  for (const Region& region : regions_) {
    const bool is_after = low >= region.high;
    const uint64_t distance = is_after ? low - region.high + 1 : (region.low >= high ? region.low - high + 1 : 0);
    if (distance < best_distance) {
      best = &region;
      best_distance = distance;
      after = is_after;
    }
  }
  char text[200];
  if (best_distance == 0) {
    std::snprintf(text, sizeof text, "overlapping %s [0x%010" PRIx64 ", 0x%010" PRIx64 ")", best->name.c_str(),
                  best->low, best->high);
  } else if (after) {
    std::snprintf(text, sizeof text, "starting %" PRIu64 " bytes after the end of %s [0x%010" PRIx64 ", 0x%010" PRIx64 ")",
                  low - best->high, best->name.c_str(), best->low, best->high);
  } else {
    std::snprintf(text, sizeof text, "ending %" PRIu64 " bytes before %s [0x%010" PRIx64 ", 0x%010" PRIx64 ")",
                  best->low - high, best->name.c_str(), best->low, best->high);
  }
  return text;
}

}  // namespace kb
