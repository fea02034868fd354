#include "log.h"

#include <cstdio>
#include <vector>

namespace kb {

std::string Log::stamp() const {
  if (cycle_ == nullptr) return "";
  return "[" + std::to_string(*cycle_) + "] ";
}

std::string Log::format_message(const char* format, va_list arguments) const {
  va_list copy;
  va_copy(copy, arguments);
  const int length = std::vsnprintf(nullptr, 0, format, copy);
  va_end(copy);
  std::vector<char> buffer(static_cast<size_t>(length > 0 ? length : 0) + 1);
  std::vsnprintf(buffer.data(), buffer.size(), format, arguments);
  return std::string(buffer.data());
}

void Log::error(const char* format, ...) {
  va_list arguments;
  va_start(arguments, format);
  const std::string message = stamp() + format_message(format, arguments);
  va_end(arguments);
  if (errors_ == 0) first_error_ = message;
  ++errors_;
  if (errors_ <= print_limit_) {
    std::printf("ERROR %s\n", message.c_str());
  } else if (errors_ == print_limit_ + 1 && print_limit_ > 0) {
    std::printf("ERROR further errors not printed\n");
  }
  std::fflush(stdout);
}

void Log::note(const char* format, ...) {
  va_list arguments;
  va_start(arguments, format);
  const std::string message = stamp() + format_message(format, arguments);
  va_end(arguments);
  std::printf("%s\n", message.c_str());
  std::fflush(stdout);
}

}  // namespace kb
