#pragma once

#include <cstdarg>
#include <cstdint>
#include <map>
#include <stdexcept>
#include <string>

namespace tb {

// thrown to stop the running test at once
struct Fatal : std::runtime_error {
  explicit Fatal(const std::string &what) : std::runtime_error(what) {}
};

class Report {
 public:
  static Report &get();

  void error(const char *format, ...) __attribute__((format(printf, 2, 3)));
  // An error of a check with a stable id (TB_CHECK_ID). It counts as an error as any other
  // does, and also under its id, so that the list runner can tell an expected failure of that
  // check (known_issues.list) from every other error of the test.
  void error_id(const char *id, const char *format, ...) __attribute__((format(printf, 3, 4)));
  void info(const char *format, ...) __attribute__((format(printf, 2, 3)));
  // a rule that the specification does not state yet: counted and printed, never failed
  void warning(const char *format, ...) __attribute__((format(printf, 2, 3)));
  [[noreturn]] void fatal(const char *format, ...) __attribute__((format(printf, 2, 3)));

  int errors() const { return errors_; }
  int warnings() const { return warnings_; }
  const std::string &first_warning() const { return first_warning_; }
  const std::string &first_error() const { return first_; }
  // failures of each check id, every one of them also counted in errors()
  const std::map<std::string, int> &id_errors() const { return id_errors_; }
  void set_cycle_source(const uint64_t *cycle) { cycle_ = cycle; }
  void set_quiet(bool quiet) { quiet_ = quiet; }
  uint64_t cycle() const { return cycle_ ? *cycle_ : 0; }

 private:
  static constexpr int kPrintLimit = 50;
  static constexpr int kErrorLimit = 10000;
  void verror(const char *id, const char *format, va_list args);
  int errors_ = 0;
  int warnings_ = 0;
  bool quiet_ = false;
  std::string first_;
  std::string first_warning_;
  std::map<std::string, int> id_errors_;
  const uint64_t *cycle_ = nullptr;
};

#define TB_ERROR(...) ::tb::Report::get().error(__VA_ARGS__)
#define TB_INFO(...) ::tb::Report::get().info(__VA_ARGS__)
#define TB_WARNING(...) ::tb::Report::get().warning(__VA_ARGS__)
#define TB_FATAL(...) ::tb::Report::get().fatal(__VA_ARGS__)
#define TB_CHECK(cond, ...)                 \
  do {                                      \
    if (!(cond)) TB_ERROR(__VA_ARGS__);     \
  } while (0)
// A check with a stable id, for the targets that a known issue may expect to fail: the id
// (letters, digits, '_', '.', '-') is printed with the message and counted apart.
#define TB_CHECK_ID(id, cond, ...)                                     \
  do {                                                                 \
    if (!(cond)) ::tb::Report::get().error_id(id, __VA_ARGS__);        \
  } while (0)

}  // namespace tb
