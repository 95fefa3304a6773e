#include "tb_types.h"

#include <cstdarg>

namespace sx {

// REPORTING
void Report::error(const char* fmt, ...) {
  errors++;
  if (quiet || errors > max_print) return;
  va_list args;
  va_start(args, fmt);
  std::fprintf(stdout, "ERROR @%llu: ", (unsigned long long)cycle);
  std::vfprintf(stdout, fmt, args);
  std::fprintf(stdout, "\n");
  va_end(args);
  if (errors == max_print) std::fprintf(stdout, "further errors not printed\n");
}

void Report::info(const char* fmt, ...) {
  if (!verbose) return;
  va_list args;
  va_start(args, fmt);
  std::fprintf(stdout, "@%llu: ", (unsigned long long)cycle);
  std::vfprintf(stdout, fmt, args);
  std::fprintf(stdout, "\n");
  va_end(args);
}

}  // namespace sx
