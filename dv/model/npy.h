#pragma once

#include <cstdint>
#include <cstdio>
#include <string>
#include <type_traits>
#include <vector>

namespace kb {

template <typename T>
const char* npy_type() {
  if (std::is_same<T, int8_t>::value) return "<i1";
  if (std::is_same<T, uint8_t>::value) return "|u1";
  if (std::is_same<T, int16_t>::value) return "<i2";
  if (std::is_same<T, int32_t>::value) return "<i4";
  if (std::is_same<T, int64_t>::value) return "<i8";
  return "<f8";
}

// little-endian version 1.0 .npy, read by numpy.load
template <typename T>
bool write_npy(const std::string& path, const std::vector<T>& values,
               const std::vector<unsigned>& shape) {
  std::string dimensions;
  for (unsigned size : shape) dimensions += std::to_string(size) + ", ";
  std::string header = std::string("{'descr': '") + npy_type<T>() +
                       "', 'fortran_order': False, 'shape': (" + dimensions + "), }";
  const size_t unpadded = 10 + header.size() + 1;
  header.append((64 - unpadded % 64) % 64, ' ');
  header.push_back('\n');
  FILE* file = std::fopen(path.c_str(), "wb");
  if (file == nullptr) return false;
  const uint16_t length = static_cast<uint16_t>(header.size());
  const char magic[8] = {'\x93', 'N', 'U', 'M', 'P', 'Y', 1, 0};
  bool good = std::fwrite(magic, 1, 8, file) == 8;
  const uint8_t length_bytes[2] = {static_cast<uint8_t>(length), static_cast<uint8_t>(length >> 8)};
  good &= std::fwrite(length_bytes, 1, 2, file) == 2;
  good &= std::fwrite(header.data(), 1, header.size(), file) == header.size();
  if (!values.empty()) good &= std::fwrite(values.data(), sizeof(T), values.size(), file) == values.size();
  good &= std::fclose(file) == 0;
  return good;
}

}  // namespace kb
