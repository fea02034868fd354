#pragma once

#include <cstdarg>
#include <cstdint>
#include <string>

namespace kb {

// failures and notes of one test, stamped with the clock cycle
class Log {
 public:
  void attach_clock(const uint64_t* cycle) { cycle_ = cycle; }

  void error(const char* format, ...) __attribute__((format(printf, 2, 3)));
  void note(const char* format, ...) __attribute__((format(printf, 2, 3)));

  bool failed() const { return errors_ > 0; }
  unsigned errors() const { return errors_; }
  const std::string& first_error() const { return first_error_; }

  void set_print_limit(unsigned limit) { print_limit_ = limit; }

 private:
  std::string stamp() const;
  std::string format_message(const char* format, va_list arguments) const;

  const uint64_t* cycle_ = nullptr;
  unsigned errors_ = 0;
  unsigned print_limit_ = 20;
  std::string first_error_;
};

}  // namespace kb
