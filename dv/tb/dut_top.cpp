// Partitioner top binding

#include "Vlhj_top.h"
#include "dut.h"

namespace tb {

std::unique_ptr<Dut> make_dut(VerilatedContext* context) { return std::make_unique<DutBinding<Vlhj_top>>(context); }

}  // namespace tb
