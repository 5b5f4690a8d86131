// Testbench log and verdict

#ifndef TB_LOG_H
#define TB_LOG_H

#include <cctype>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <map>
#include <string>

namespace tb {

class Log {
 public:
  static Log& get() {
    static Log log;
    return log;
  }

  uint64_t time_ps = 0;
  uint64_t cycle = 0;
  int errors = 0;
  int max_printed = 300;  // errors printed in all
  int max_per_kind = 6;   // errors printed per kind (message with its numbers removed)
  bool verbose = false;
  std::map<std::string, int> kinds;

  void info(const char* format, ...) __attribute__((format(printf, 2, 3))) {
    va_list args;
    va_start(args, format);
    emit("", format, args);
    va_end(args);
  }

  void debug(const char* format, ...) __attribute__((format(printf, 2, 3))) {
    if (!verbose) return;
    va_list args;
    va_start(args, format);
    emit("debug: ", format, args);
    va_end(args);
  }

  void error(const char* format, ...) __attribute__((format(printf, 2, 3))) {
    ++errors;
    char text[2048];
    va_list args;
    va_start(args, format);
    std::vsnprintf(text, sizeof text, format, args);
    va_end(args);
    int seen = ++kinds[kind_of(text)];
    if (errors > max_printed || seen > max_per_kind) {
      if (seen == max_per_kind + 1) std::printf("[%s] further errors of this kind are counted only\n", stamp().c_str());
      return;
    }
    std::printf("[%s] ERROR: %s\n", stamp().c_str(), text);
    std::fflush(stdout);
  }

  // Counts per kind, for the end of a test
  void summary() const {
    for (const auto& kind : kinds) std::printf("  %6d x %s\n", kind.second, kind.first.c_str());
  }

  static std::string kind_of(const char* text) {
    std::string kind;
    for (const char* c = text; *c; ++c) {
      bool number = std::isdigit(static_cast<unsigned char>(*c)) != 0;
      if (c[0] == '0' && c[1] == 'x') {
        c += 2;
        while (std::isxdigit(static_cast<unsigned char>(*c))) ++c;
        --c;
        number = true;
      } else if (number) {
        while (std::isdigit(static_cast<unsigned char>(c[1]))) ++c;
      }
      kind += number ? "#" : std::string(1, *c);
    }
    return kind;
  }

  std::string stamp() const {
    char text[64];
    std::snprintf(text, sizeof text, "%10.3f us c%-8llu", double(time_ps) * 1e-6, (unsigned long long)cycle);
    return text;
  }

 private:
  void emit(const char* prefix, const char* format, va_list args) {
    char text[2048];
    std::vsnprintf(text, sizeof text, format, args);
    std::printf("[%s] %s%s\n", stamp().c_str(), prefix, text);
    std::fflush(stdout);
  }
};

inline Log& log() { return Log::get(); }

// Format into a string
inline std::string strf(const char* format, ...) __attribute__((format(printf, 1, 2)));
inline std::string strf(const char* format, ...) {
  char text[1024];
  va_list args;
  va_start(args, format);
  std::vsnprintf(text, sizeof text, format, args);
  va_end(args);
  return text;
}

}  // namespace tb

#endif
