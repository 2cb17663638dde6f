#include <unistd.h>

#include <atomic>
#include <climits>
#include <string>

#include "verilated.h"
#include "verilated_cov.h"

extern "C" void __real__ZN13VerilatedSymsD2Ev(VerilatedSyms* syms);

namespace {

std::atomic<unsigned> models_written{0};

// data of the model at <build>/<model>/<model> goes to <build>/<model>/coverage
std::string data_folder() {
  char path[PATH_MAX];
  const ssize_t length = readlink("/proc/self/exe", path, sizeof path - 1);
  if (length <= 0) return "coverage";
  std::string exe(path, size_t(length));
  return exe.substr(0, exe.rfind('/')) + "/coverage";
}

}  // namespace

// The counters of a model are read by its context only while the model lives, and the
// harnesses delete models with or without final(), several to a context. The link wraps the
// destructor of the symbol table base, which every model runs last, so each model writes its
// counts once and clears its points before the next model of the context inserts its own.
extern "C" void __wrap__ZN13VerilatedSymsD2Ev(VerilatedSyms* syms) {
  VerilatedCovContext* coverage = syms->_vm_contextp__->coveragep();
  const std::string folder = data_folder();
  // Process IDs wrap, so a later process of the same model can get the ID of an earlier one. It
  // takes the next free number instead of overwriting that process's files.
  std::string name;
  do {
    name = folder + "/" + std::to_string(getpid()) + "_" + std::to_string(models_written++) + ".dat";
  } while (access(name.c_str(), F_OK) == 0);
  Verilated::mkdir(folder.c_str());
  coverage->write(name);

  // The writer sums the counts of every instance of a module into one record. The cover points
  // are written again, one record per instance, into a file of the same name in instances/, so
  // the report can tell the wrappers of the core complex apart.
  const std::string instances = folder + "/instances";
  Verilated::mkdir(instances.c_str());
  coverage->clearNonMatch("v_user/");
  coverage->forcePerInstance(true);
  coverage->write(instances + name.substr(folder.size()));
  coverage->forcePerInstance(false);
  coverage->clear();
  __real__ZN13VerilatedSymsD2Ev(syms);
}
