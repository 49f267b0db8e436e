#include <cstdio>
#include <cstring>
#include <string>

#include "verilated_saif_c.h"

// Tracing one stage model traces every model of the context, so one SAIF
// file holds all stages. It is written at the settled values of each time
// step when the next step's first evaluation begins, so that the stages'
// evaluations in between leave no false toggles.
struct kmap_stage_trace {
    Vkmap_stage* model = nullptr;
    VerilatedSaifC* saif = nullptr;
    std::string path;
    uint64_t start = 0;
    uint64_t last = 0;
    bool evaluated = false;
};

static kmap_stage_trace& kmap_stage_trace_state() {
    static kmap_stage_trace trace;
    return trace;
}

static void kmap_stage_add(Vkmap_stage* model, const char*) {
    Verilated::traceEverOn(true);
    if (!kmap_stage_trace_state().model) kmap_stage_trace_state().model = model;
}

static void kmap_stage_sample(Vkmap_stage*) {
    kmap_stage_trace& trace = kmap_stage_trace_state();
    const uint64_t now = VL_TIME_Q();
    if (trace.saif && trace.evaluated && now != trace.last) trace.saif->dump(trace.last);
    trace.last = now;
    trace.evaluated = true;
}

// The writer counts DURATION from time zero, whenever the file was opened,
// so the line is overwritten with the window. The new number is never longer
// and is padded with blanks.
static int kmap_saif_duration(const std::string& path, uint64_t duration) {
    FILE* file = std::fopen(path.c_str(), "r+");
    if (!file) return 1;
    char line[256];
    long at = 0;
    while (std::fgets(line, sizeof line, file)) {
        if (std::strncmp(line, "(DURATION ", 10) == 0) {
            std::string text = "(DURATION " + std::to_string(duration) + ")";
            const size_t width = std::strlen(line) - 1;
            if (text.size() > width) break;
            text.resize(width, ' ');
            std::fseek(file, at, SEEK_SET);
            std::fputs(text.c_str(), file);
            std::fclose(file);
            return 0;
        }
        at = std::ftell(file);
    }
    std::fclose(file);
    return 1;
}

extern "C" int kmap_saif_open(const char* path) {
    kmap_stage_trace& trace = kmap_stage_trace_state();
    if (!trace.model || trace.saif) return 1;
    trace.path = path;
    trace.saif = new VerilatedSaifC;
    trace.model->trace(trace.saif, 99);
    trace.saif->open(trace.path.c_str());
    trace.start = trace.last;
    return 0;
}

extern "C" int kmap_saif_close() {
    kmap_stage_trace& trace = kmap_stage_trace_state();
    if (!trace.saif) return 1;
    trace.saif->dump(trace.last);
    trace.saif->close();
    delete trace.saif;
    trace.saif = nullptr;
    return kmap_saif_duration(trace.path, trace.last - trace.start);
}
