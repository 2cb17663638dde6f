#include <cstdint>

#include "verilated.h"

// Every concurrent assertion asks the context, through an out-of-line call, whether assertions
// are on and how often they were killed, on each evaluation; in the top-level models that was
// about a quarter of the run time. The link wraps the query with a small cache of its answers,
// and wraps every control call that can change them so that the cache is dropped. Run-time
// arguments (+verilator+noassert) are read before the first evaluation, so they need no wrap.

extern "C" {
uint32_t __real__ZNK16VerilatedContext12assertCtlGetE23VerilatedAssertCtlQueryhh(
    const VerilatedContext* context, VerilatedAssertCtlQuery query, VerilatedAssertType_t type,
    VerilatedAssertDirectiveType_t directive);
void __real__ZN16VerilatedContext8assertOnEb(VerilatedContext* context, bool flag);
void __real__ZN16VerilatedContext11assertOnSetEhh(VerilatedContext* context, VerilatedAssertType_t types,
                                                 VerilatedAssertDirectiveType_t directives);
void __real__ZN16VerilatedContext13assertOnClearEhh(VerilatedContext* context, VerilatedAssertType_t types,
                                                   VerilatedAssertDirectiveType_t directives);
void __real__ZN16VerilatedContext9assertCtlEjhh(VerilatedContext* context, uint32_t control_type,
                                               VerilatedAssertType_t types,
                                               VerilatedAssertDirectiveType_t directives);
void __real__ZN16VerilatedContext16assertCtlsLockedEb(VerilatedContext* context, bool flag);
}

namespace {

struct Answer {
  const VerilatedContext* context;
  uint32_t key;
  uint32_t generation;
  uint32_t value;
};

constexpr unsigned ANSWER_BITS = 6;
Answer answers[1u << ANSWER_BITS];

// zero marks an empty entry
uint32_t generation = 1;

}  // namespace

extern "C" uint32_t __wrap__ZNK16VerilatedContext12assertCtlGetE23VerilatedAssertCtlQueryhh(
    const VerilatedContext* context, VerilatedAssertCtlQuery query, VerilatedAssertType_t type,
    VerilatedAssertDirectiveType_t directive) {
  const uint32_t key = (uint32_t(query) << 16) | (uint32_t(type) << 8) | directive;
  Answer& answer = answers[(key * 2654435761u) >> (32 - ANSWER_BITS)];
  if (answer.generation != generation || answer.context != context || answer.key != key) {
    answer.value =
        __real__ZNK16VerilatedContext12assertCtlGetE23VerilatedAssertCtlQueryhh(context, query, type, directive);
    answer.context = context;
    answer.key = key;
    answer.generation = generation;
  }
  return answer.value;
}

extern "C" void __wrap__ZN16VerilatedContext8assertOnEb(VerilatedContext* context, bool flag) {
  ++generation;
  __real__ZN16VerilatedContext8assertOnEb(context, flag);
}

extern "C" void __wrap__ZN16VerilatedContext11assertOnSetEhh(VerilatedContext* context, VerilatedAssertType_t types,
                                                             VerilatedAssertDirectiveType_t directives) {
  ++generation;
  __real__ZN16VerilatedContext11assertOnSetEhh(context, types, directives);
}

extern "C" void __wrap__ZN16VerilatedContext13assertOnClearEhh(VerilatedContext* context, VerilatedAssertType_t types,
                                                               VerilatedAssertDirectiveType_t directives) {
  ++generation;
  __real__ZN16VerilatedContext13assertOnClearEhh(context, types, directives);
}

extern "C" void __wrap__ZN16VerilatedContext9assertCtlEjhh(VerilatedContext* context, uint32_t control_type,
                                                           VerilatedAssertType_t types,
                                                           VerilatedAssertDirectiveType_t directives) {
  ++generation;
  __real__ZN16VerilatedContext9assertCtlEjhh(context, control_type, types, directives);
}

extern "C" void __wrap__ZN16VerilatedContext16assertCtlsLockedEb(VerilatedContext* context, bool flag) {
  ++generation;
  __real__ZN16VerilatedContext16assertCtlsLockedEb(context, flag);
}
