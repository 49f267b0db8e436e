#include "Vtb_top__Syms.h"
#include "svdpi.h"
#include "verilated_saif_c.h"

// The SAIF writer counts time from its last dump, which is zero for a new
// file, so a file opened in mid-run would add the time before it to every
// bit's T0 or T1. The writer is moved to the present time before it opens.
struct kmap_saif_origin : VerilatedSaif {
    void start(uint64_t time) { emitTimeChange(time); }
};

static Vtb_top__Syms* kmap_saif_syms() {
    const VerilatedScope* scope = static_cast<const VerilatedScope*>(svGetScope());
    return scope ? static_cast<Vtb_top__Syms*>(scope->symsp()) : nullptr;
}

// The file is installed as the model's own dump file, which the $dumpvars of
// the testbench then finds open, so every time step is written.
extern "C" int kmap_saif_open(const char* path) {
    Vtb_top__Syms* syms = kmap_saif_syms();
    if (!syms) return 1;
    const VerilatedLockGuard lock{syms->__Vm_dumperMutex};
    if (syms->__Vm_dumperp) return 1;
    VerilatedSaifC* saif = new VerilatedSaifC;
    static_cast<kmap_saif_origin*>(saif->spTrace())->start(VL_TIME_Q());
    syms->__Vm_modelp->trace(saif, 99, 0);
    saif->open(path);
    syms->__Vm_dumperp = saif;
    syms->__Vm_dumping = true;
    return 0;
}

extern "C" int kmap_saif_close() {
    Vtb_top__Syms* syms = kmap_saif_syms();
    if (!syms || !syms->__Vm_dumperp) return 1;
    syms->_traceDumpClose();
    return 0;
}
