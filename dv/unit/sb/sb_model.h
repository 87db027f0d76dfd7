#pragma once

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <string>
#include <vector>

// store-buffer reference model: entries in allocation order, tentative groups
// and the sealed prefix, built from the coalescing rules of the interface
// specification

enum { KIND_STORE = 0, KIND_FENCE = 1, KIND_AMO = 2 };
enum { ITEM_GROUP = 0, ITEM_FENCE = 1, ITEM_AMO = 2 };
enum { MODE_NONE = 0, MODE_YOUNGEST = 1, MODE_GROUPS = 2 };

struct SbConfig {
    int mode = MODE_GROUPS;
    int narrow = 0;
    int drain_timer = 64;
    int watermark = 24;
    int rank_bits = 10;
    int epoch = 0;
};

struct SbOp {
    int kind = KIND_STORE;
    int amo_op = 0;
    uint64_t addr = 0;
    int size = 3;
    uint64_t data = 0;
};

struct SbEntry {
    int kind = ITEM_GROUP;
    uint64_t line = 0;
    uint8_t bytes[64] = {};
    uint64_t mask = 0;
    int epoch = 0;
    long group = 0;
    bool sealed = false;
    int amo_op = 0;
    int amo_offset = 0;
    int amo_size = 0;
    uint64_t operand = 0;
    long created = 0;
    long touched = 0;
};

class SbModel {
public:
    int group_lines;
    SbConfig cfg;
    std::deque<SbEntry> entries;
    long next_group = 1;
    long last_seal_event = -1000;
    long last_pressure = -1000;
    long inferred_seals = 0;
    long merges = 0;
    std::string error;
    std::vector<int> merge_log;

    explicit SbModel(int lines) : group_lines(lines) {}

    void reset() {
        entries.clear();
        error.clear();
    }

    uint64_t rank(uint64_t line) const { return line & ((1ull << cfg.rank_bits) - 1); }

    int effective_mode() const {
        if (cfg.mode == MODE_GROUPS && !cfg.narrow) return MODE_GROUPS;
        if (cfg.mode == MODE_GROUPS || cfg.mode == MODE_YOUNGEST) return MODE_YOUNGEST;
        return MODE_NONE;
    }

    int first_open() const {
        int index = 0;
        while (index < (int)entries.size() && entries[index].sealed) index++;
        return index;
    }

    int open_count() const { return (int)entries.size() - first_open(); }

    void seal_all() {
        if (getenv("SB_TRACE")) printf("trace seal_all %zu\n", entries.size());
        for (auto& entry : entries) entry.sealed = true;
    }

    int youngest_of_line(uint64_t line) const {
        for (int index = (int)entries.size() - 1; index >= 0; index--)
            if (entries[index].kind == ITEM_GROUP && entries[index].line == line) return index;
        return -1;
    }

    int group_first(int index) const {
        while (index > 0 && entries[index - 1].group == entries[index].group &&
               !entries[index - 1].sealed)
            index--;
        return index;
    }

    // distinct ranks, size and one epoch over [from, to)
    bool legal_range(int from, int to) const {
        if (to - from > group_lines) return false;
        for (int a = from; a < to; a++) {
            if (entries[a].kind != ITEM_GROUP) return false;
            if (entries[a].epoch != entries[from].epoch) return false;
            for (int b = a + 1; b < to; b++)
                if (rank(entries[a].line) == rank(entries[b].line)) return false;
        }
        return true;
    }

    bool merge_legal(int target) const {
        int mode = effective_mode();
        if (target < 0 || entries[target].sealed || mode == MODE_NONE) return false;
        if (mode == MODE_YOUNGEST) return target == (int)entries.size() - 1;
        return legal_range(group_first(target), (int)entries.size());
    }

    static void place(SbEntry& entry, const SbOp& op) {
        int offset = (int)(op.addr & 63);
        int bytes = 1 << op.size;
        for (int k = 0; k < bytes; k++) {
            entry.bytes[offset + k] = (uint8_t)(op.data >> (8 * k));
            entry.mask |= 1ull << (offset + k);
        }
    }

    // plausible reasons for a seal that the model cannot time exactly
    bool seal_plausible(long cycle, int target) const {
        long since = entries[target].touched - 2;
        if (last_seal_event >= since) return true;
        if (last_pressure >= since) return true;
        int first = first_open();
        if (first < (int)entries.size() && cycle - entries[first].created >= cfg.drain_timer - 3) return true;
        return false;
    }

    // occupancy and region size near their seal limits
    void note_cycle(long cycle) {
        if ((int)entries.size() >= cfg.watermark - 3 || open_count() >= group_lines - 2) last_pressure = cycle;
    }

    // the target and its whole tentative group were sealed; younger entries are unknown
    void seal_through(int target) {
        int last = target;
        while (last + 1 < (int)entries.size() && entries[last + 1].kind == ITEM_GROUP &&
               entries[last + 1].group == entries[target].group)
            last++;
        if (getenv("SB_TRACE")) printf("trace seal_through %d\n", last);
        for (int k = 0; k <= last; k++) entries[k].sealed = true;
    }

    void append(const SbOp& op, long cycle) {
        SbEntry entry;
        entry.kind = op.kind == KIND_STORE ? ITEM_GROUP : op.kind == KIND_AMO ? ITEM_AMO : ITEM_FENCE;
        entry.line = op.addr >> 6;
        entry.epoch = cfg.epoch;
        entry.group = next_group++;
        entry.created = cycle;
        entry.touched = cycle;
        if (op.kind == KIND_STORE) {
            // the block holds at most group_lines unsealed entries, this one included
            if (open_count() >= group_lines) seal_through((int)entries.size() - group_lines);
            place(entry, op);
        } else {
            entry.sealed = true;
            entry.amo_op = op.amo_op;
            entry.amo_offset = (int)(op.addr & 63);
            entry.amo_size = op.size;
            entry.operand = op.data;
        }
        entries.push_back(entry);
    }

    std::string dump() const {
        std::string text;
        for (size_t k = 0; k < entries.size(); k++) {
            char line[96];
            snprintf(line, sizeof line, "  %zu kind %d line %llx rank %llx group %ld sealed %d\n", k, entries[k].kind,
                     (unsigned long long)entries[k].line, (unsigned long long)rank(entries[k].line), entries[k].group,
                     entries[k].sealed);
            text += line;
        }
        return text;
    }

    // one transferred operation and the merge flag seen for it
    void apply(const SbOp& op, bool merged, long cycle) {
        merge_log.push_back(merged);
        if (getenv("SB_TRACE"))
            printf("trace %ld kind %d line %llx merged %d size %zu\n", cycle, op.kind,
                   (unsigned long long)(op.addr >> 6), (int)merged, entries.size());
        if (op.kind != KIND_STORE) {
            if (merged) error = "fence or amo reported as merged";
            seal_all();
            append(op, cycle);
            return;
        }
        uint64_t line = op.addr >> 6;
        int target = youngest_of_line(line);
        bool legal = merge_legal(target);
        if (merged) {
            if (!legal) {
                error = "illegal merge into entry " + std::to_string(target) + " line " +
                        std::to_string(line);
                return;
            }
            merges++;
            place(entries[target], op);
            entries[target].touched = cycle;
            if (effective_mode() == MODE_GROUPS) {
                long group = entries[group_first(target)].group;
                for (int k = group_first(target); k < (int)entries.size(); k++) entries[k].group = group;
            }
            return;
        }
        if (legal) {
            if (!seal_plausible(cycle, target)) {
                error = "merge into entry " + std::to_string(target) + " was legal but not taken";
                return;
            }
            inferred_seals++;
            last_seal_event = cycle;
            seal_through(target);
        } else if (target >= 0 && !entries[target].sealed && effective_mode() != MODE_NONE) {
            // a refusal seals the region, unless the target may have been sealed already
            if (seal_plausible(cycle, target)) {
                last_seal_event = cycle;
                seal_through(target);
            } else
                seal_all();
        }
        append(op, cycle);
    }

    // youngest entry value of each doubleword byte
    void search(uint64_t addr, int size, uint8_t& mask, uint64_t& data) const {
        mask = 0;
        data = 0;
        uint64_t line = addr >> 6;
        int dword = (int)((addr >> 3) & 7);
        int first = (int)(addr & 7);
        int bytes = 1 << size;
        for (int b = first; b < first + bytes; b++) {
            int position = dword * 8 + b;
            for (int index = (int)entries.size() - 1; index >= 0; index--) {
                const SbEntry& entry = entries[index];
                if (entry.kind == ITEM_GROUP && entry.line == line && (entry.mask >> position & 1)) {
                    mask |= (uint8_t)(1u << b);
                    data |= (uint64_t)entry.bytes[position] << (8 * b);
                    break;
                }
            }
        }
    }

    bool amo_present() const {
        for (auto& entry : entries)
            if (entry.kind == ITEM_AMO) return true;
        return false;
    }

    // a group shown at the head must be whole tentative groups and legal
    std::string check_group(int count) const {
        if (count < 1 || count > group_lines) return "group size " + std::to_string(count);
        if (count > (int)entries.size()) return "group longer than the model holds";
        if (!legal_range(0, count)) return "illegal group of " + std::to_string(count);
        if (count < (int)entries.size() && entries[count].kind == ITEM_GROUP &&
            entries[count].group == entries[count - 1].group)
            return "group boundary splits a tentative group";
        return "";
    }
};
