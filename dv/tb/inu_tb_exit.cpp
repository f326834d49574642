#include <cstdio>
#include <cstdlib>

// Ends the simulation with an exit code after the verdict line, which $finish cannot give.
extern "C" void inu_tb_exit(int code) {
  std::fflush(stdout);
  std::fflush(stderr);
  std::_Exit(code);
}
