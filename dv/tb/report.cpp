#include "report.h"

#include <cstdarg>
#include <cstdio>

namespace tb {

Report &Report::get() {
  static Report report;
  return report;
}

void Report::error(const char *format, ...) {
  va_list args;
  va_start(args, format);
  verror(nullptr, format, args);
  va_end(args);
}

void Report::error_id(const char *id, const char *format, ...) {
  va_list args;
  va_start(args, format);
  verror(id, format, args);
  va_end(args);
}

void Report::verror(const char *id, const char *format, va_list args) {
  if (id) id_errors_[id]++;
  if (errors_ >= kPrintLimit) {
    // a broken run stops here rather than formatting millions of messages
    if (++errors_ >= kErrorLimit) fatal("%d errors, test stopped", errors_);
    return;
  }
  char body[1024];
  vsnprintf(body, sizeof body, format, args);
  const std::string text = id ? "[" + std::string(id) + "] " + body : std::string(body);
  if (errors_ == 0) first_ = text;
  errors_++;
  printf("ERROR @%llu: %s\n", static_cast<unsigned long long>(cycle()), text.c_str());
  if (errors_ == kPrintLimit) printf("ERROR: further errors are counted but not printed\n");
}

void Report::warning(const char *format, ...) {
  if (warnings_++ >= kPrintLimit) return;
  char text[1024];
  va_list args;
  va_start(args, format);
  vsnprintf(text, sizeof text, format, args);
  va_end(args);
  if (warnings_ == 1) first_warning_ = text;
  printf("WARNING @%llu: %s\n", static_cast<unsigned long long>(cycle()), text);
  if (warnings_ == kPrintLimit) printf("WARNING: further warnings are counted but not printed\n");
}

void Report::info(const char *format, ...) {
  if (quiet_) return;
  char text[1024];
  va_list args;
  va_start(args, format);
  vsnprintf(text, sizeof text, format, args);
  va_end(args);
  printf("@%llu: %s\n", static_cast<unsigned long long>(cycle()), text);
}

void Report::fatal(const char *format, ...) {
  char text[1024];
  va_list args;
  va_start(args, format);
  vsnprintf(text, sizeof text, format, args);
  va_end(args);
  if (errors_ == 0) first_ = text;
  errors_++;
  printf("FATAL @%llu: %s\n", static_cast<unsigned long long>(cycle()), text);
  throw Fatal(text);
}

}  // namespace tb
