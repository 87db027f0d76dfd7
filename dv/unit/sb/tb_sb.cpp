#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <type_traits>
#include <vector>

#include "Vhsb_sb.h"
#include "sb_model.h"
#include "verilated.h"

#ifndef SB_ENTRIES
#define SB_ENTRIES 32
#endif
#ifndef COMMIT_WIDTH
#define COMMIT_WIDTH 2
#endif
#ifndef LOAD_PORTS
#define LOAD_PORTS 2
#endif
#ifndef GROUP_LINES
#define GROUP_LINES 16
#endif

static const int kIndexBits = SB_ENTRIES == 32 ? 5 : SB_ENTRIES == 16 ? 4 : SB_ENTRIES == 8 ? 3 : 6;
static const int kBulkPorts = 4;
static int g_argc = 0;
static char** g_argv = nullptr;

// bit-field access on narrow and wide verilated signals
template <class T>
typename std::enable_if<std::is_integral<T>::value>::type put(T& signal, int lsb, int width, uint64_t value) {
    uint64_t mask = width >= 64 ? ~0ull : ((1ull << width) - 1);
    uint64_t word = (uint64_t)signal;
    word = (word & ~(mask << lsb)) | ((value & mask) << lsb);
    signal = (T)word;
}
template <std::size_t N>
void put(VlWide<N>& signal, int lsb, int width, uint64_t value) {
    for (int k = 0; k < width; k++) {
        int bit = lsb + k;
        uint32_t flag = 1u << (bit % 32);
        if ((value >> k) & 1)
            signal[bit / 32] |= flag;
        else
            signal[bit / 32] &= ~flag;
    }
}
template <class T>
typename std::enable_if<std::is_integral<T>::value, uint64_t>::type get(const T& signal, int lsb, int width) {
    uint64_t mask = width >= 64 ? ~0ull : ((1ull << width) - 1);
    return ((uint64_t)signal >> lsb) & mask;
}
template <std::size_t N>
uint64_t get(const VlWide<N>& signal, int lsb, int width) {
    uint64_t value = 0;
    for (int k = 0; k < width; k++) {
        int bit = lsb + k;
        value |= (uint64_t)((signal[bit / 32] >> (bit % 32)) & 1) << k;
    }
    return value;
}

struct Result {
    bool pass = true;
    std::string note;
    void fail(const std::string& why) {
        if (pass) note = why;
        pass = false;
    }
};

struct Search {
    bool valid = false;
    uint8_t mask = 0;
    uint64_t data = 0;
    uint64_t addr = 0;
};

// the testbench plays the store queue, the load pipeline and the group sequencer
class Bench {
public:
    static constexpr long kCycleLimit = 500000;
    std::unique_ptr<VerilatedContext> context;
    std::unique_ptr<Vhsb_sb> dut;
    SbModel model{GROUP_LINES};
    std::mt19937_64 random;
    Result result;
    long cycle = 0;

    std::deque<SbOp> queue;
    std::vector<SbOp> accepted_last;
    Search search_last[LOAD_PORTS];
    bool amo_expected = false;
    bool amo_in_flight = false;

    // sequencer emulation
    int done_delay_min = 0;
    int done_delay_max = 6;
    int grp_state = 0;
    int grp_count = 0;
    int grp_kind = 0;
    int grp_head = 0;
    int grp_step = 0;
    int grp_wait = 0;
    long lines_drained = 0;
    long groups_drained = 0;
    long old_epoch_cycles = 0;
    long old_epoch_fall = -1;
    bool old_epoch_seen = false;
    long stores_sent = 0;
    std::vector<std::vector<uint64_t>> drained_lines;

    // stimulus knobs
    int valid_percent = 70;
    int search_percent = 50;
    int fwd_seal_percent = 1;
    int seal_req_percent = 0;
    bool seal_req_now = false;
    bool config_moved = false;
    std::vector<uint64_t> search_lines;

    explicit Bench(uint64_t seed) : random(seed) {
        context.reset(new VerilatedContext);
        context->fatalOnError(false);
        if (g_argc) context->commandArgs(g_argc, g_argv);
        dut.reset(new Vhsb_sb(context.get()));
    }

    uint64_t roll(uint64_t range) { return random() % range; }

    void apply_config() {
        dut->cfg_mode = model.cfg.mode;
        dut->cfg_narrow = model.cfg.narrow;
        dut->cfg_drain_timer = model.cfg.drain_timer;
        dut->cfg_watermark = model.cfg.watermark;
        dut->cfg_rank_bits = model.cfg.rank_bits;
        dut->cfg_epoch = model.cfg.epoch;
    }

    void tick() {
        dut->clk = 1;
        dut->eval();
        dut->clk = 0;
        dut->eval();
        cycle++;
        // cycle watchdog: every test here ends far below this bound
        if (cycle > kCycleLimit) {
            printf("FAIL cycle watchdog: a test ran past %ld cycles\n", kCycleLimit);
            printf("0 passed, 1 failed\n");
            exit(1);
        }
    }

    void reset(int cycles) {
        dut->rst = 1;
        apply_config();
        dut->sq_sb_valid = 0;
        dut->fwd_sb_valid = 0;
        dut->fwd_sb_seal = 0;
        dut->cfg_seal_req = 0;
        dut->grp_sb_merge_valid = 0;
        dut->grp_sb_done = 0;
        for (int k = 0; k < cycles; k++) {
            dut->eval();
            if (get(dut->sb_sq_ready, 0, COMMIT_WIDTH) != 0) result.fail("ready high during reset");
            tick();
        }
        dut->rst = 0;
        model.reset();
        accepted_last.clear();
        for (auto& search : search_last) search = Search();
        amo_expected = false;
        amo_in_flight = false;
        grp_state = 0;
    }

    void check_errors() {
        if (context->gotError()) {
            result.fail("assertion failed in cycle " + std::to_string(cycle));
            context->gotError(false);
        }
        if (!model.error.empty()) {
            if (getenv("SB_DEBUG")) printf("%s\n%s", model.error.c_str(), model.dump().c_str());
            result.fail(model.error + " in cycle " + std::to_string(cycle));
            model.error.clear();
        }
    }

    uint64_t entry_line(int index) { return get(dut->sb_entry_line, index * 42, 42); }

    // amo operation as committed, for the whole life of the item
    void check_amo() {
        const SbEntry& first = model.entries[0];
        if (dut->sb_grp_amo_op != (unsigned)first.amo_op) result.fail("amo op");
        if (dut->sb_grp_amo_offset != (unsigned)first.amo_offset) result.fail("amo offset");
        if (dut->sb_grp_amo_size != (unsigned)first.amo_size) result.fail("amo size");
        if (dut->sb_grp_amo_operand != first.operand) result.fail("amo operand");
    }

    // drives the sequencer side; returns after setting this cycle's inputs
    void drive_group() {
        dut->grp_sb_merge_valid = 0;
        dut->grp_sb_done = 0;
        for (int port = 0; port < kBulkPorts; port++) put(dut->grp_sb_read_index, port * kIndexBits, kIndexBits, 0);
        if (grp_state == 1) {
            // merge old data into one entry that is not full
            while (grp_step < grp_count) {
                if (model.entries[grp_step].mask != ~0ull) break;
                grp_step++;
            }
            if (grp_step < grp_count) {
                int index = (grp_head + grp_step) % SB_ENTRIES;
                dut->grp_sb_merge_valid = 1;
                dut->grp_sb_merge_index = index;
                for (int word = 0; word < 8; word++) put(dut->grp_sb_merge_data, word * 64, 64, random());
            }
        } else if (grp_state == 2) {
            for (int port = 0; port < kBulkPorts; port++) {
                int step = grp_step + port;
                if (step < grp_count)
                    put(dut->grp_sb_read_index, port * kIndexBits, kIndexBits, (grp_head + step) % SB_ENTRIES);
            }
        } else if (grp_state == 3) {
            if (grp_wait == 0) dut->grp_sb_done = 1;
        }
    }

    void observe_group() {
        if (grp_state == 0) {
            if (!dut->sb_grp_valid) return;
            grp_kind = dut->sb_grp_kind;
            grp_head = dut->sb_grp_head;
            grp_count = dut->sb_grp_count;
            if (model.entries.empty()) {
                result.fail("head item shown with an empty model");
                return;
            }
            const SbEntry& first = model.entries[0];
            if (grp_kind != first.kind) {
                result.fail("head kind " + std::to_string(grp_kind) + " expected " + std::to_string(first.kind));
                return;
            }
            if (dut->sb_grp_epoch != (unsigned)first.epoch) result.fail("head epoch");
            if (grp_kind == ITEM_GROUP) {
                std::string why = model.check_group(grp_count);
                if (!why.empty()) {
                    result.fail(why + " in cycle " + std::to_string(cycle));
                    return;
                }
                std::vector<uint64_t> lines;
                if (getenv("SB_TRACE")) printf("trace %ld head group %d\n", cycle, grp_count);
                for (int k = 0; k < grp_count; k++) {
                    model.entries[k].sealed = true;
                    uint64_t line = entry_line((grp_head + k) % SB_ENTRIES);
                    lines.push_back(line);
                    if (line != model.entries[k].line) result.fail("entry line differs");
                    bool full = (get(dut->sb_entry_full, (grp_head + k) % SB_ENTRIES, 1) != 0);
                    if (full != (model.entries[k].mask == ~0ull)) result.fail("entry full flag differs");
                }
                drained_lines.push_back(lines);
                if (dut->sb_grp_next_valid) {
                    int next_count = dut->sb_grp_next_count;
                    if ((int)dut->sb_grp_next_head != (grp_head + grp_count) % SB_ENTRIES)
                        result.fail("next head");
                    if (grp_count + next_count > (int)model.entries.size())
                        result.fail("next group beyond the model");
                    else {
                        for (int k = grp_count; k < grp_count + next_count; k++)
                            if (model.entries[k].kind != ITEM_GROUP) result.fail("next group holds an item");
                    }
                }
                grp_state = 1;
                grp_step = 0;
            } else {
                if (grp_kind == ITEM_FENCE && grp_count != 0) result.fail("fence count");
                if (grp_kind == ITEM_AMO) {
                    if (grp_count != 1) result.fail("amo count");
                    if (entry_line(grp_head) != first.line) result.fail("amo line");
                    if (get(dut->sb_entry_full, grp_head, 1) != 0) result.fail("amo entry holds store bytes");
                    check_amo();
                    // the amo's line is merged and read back like a one-line group
                    grp_state = 1;
                    grp_step = 0;
                    return;
                }
                grp_state = 3;
                grp_wait = done_delay_min + (int)roll(done_delay_max - done_delay_min + 1);
            }
            return;
        }
        if (grp_kind == ITEM_AMO) check_amo();
        if (grp_state == 1) {
            if (dut->grp_sb_merge_valid) {
                SbEntry& entry = model.entries[grp_step];
                for (int b = 0; b < 64; b++)
                    if (!(entry.mask >> b & 1)) entry.bytes[b] = (uint8_t)get(dut->grp_sb_merge_data, 8 * b, 8);
                entry.mask = ~0ull;
                grp_step++;
            } else {
                grp_state = 2;
                grp_step = 0;
            }
            return;
        }
        if (grp_state == 2) {
            for (int port = 0; port < kBulkPorts; port++) {
                int step = grp_step + port;
                if (step >= grp_count) break;
                const SbEntry& entry = model.entries[step];
                for (int b = 0; b < 64; b++) {
                    uint64_t seen = get(dut->sb_grp_read_data, port * 512 + 8 * b, 8);
                    if (seen != entry.bytes[b]) {
                        result.fail("line data of entry " + std::to_string(step) + " byte " + std::to_string(b));
                        break;
                    }
                }
            }
            grp_step += kBulkPorts;
            if (grp_step >= grp_count) {
                grp_state = 3;
                grp_wait = done_delay_min + (int)roll(done_delay_max - done_delay_min + 1);
            }
            return;
        }
        if (grp_state == 3) {
            if (grp_wait > 0) {
                grp_wait--;
                return;
            }
            int length = grp_kind == ITEM_GROUP ? grp_count : 1;
            if (grp_kind == ITEM_GROUP) {
                lines_drained += grp_count;
                groups_drained++;
            }
            if (grp_kind == ITEM_AMO) amo_in_flight = false;
            for (int k = 0; k < length && !model.entries.empty(); k++) model.entries.pop_front();
            grp_state = 0;
        }
    }

    SbOp random_op(const std::vector<uint64_t>& lines, int fence_percent, int amo_percent) {
        SbOp op;
        int pick = (int)roll(100);
        uint64_t line = lines[roll(lines.size())];
        if (pick < fence_percent) {
            op.kind = KIND_FENCE;
            return op;
        }
        if (pick < fence_percent + amo_percent) {
            op.kind = KIND_AMO;
            op.amo_op = (int)roll(9);
            op.size = 2 + (int)roll(2);
            op.addr = (line << 6) | (roll(64) & ~((1ull << op.size) - 1));
            op.data = random();
            return op;
        }
        op.size = (int)roll(4);
        op.addr = (line << 6) | (roll(64) & ~((1ull << op.size) - 1));
        op.data = random() & (op.size == 3 ? ~0ull : ((1ull << (8 << op.size)) - 1));
        return op;
    }

    // one clock cycle with the given offer policy
    void step(bool offer) {
        // transfer lanes from the head of the queue
        int lanes = 0;
        dut->sq_sb_valid = 0;
        if (offer && !queue.empty() && !amo_in_flight && (int)roll(100) < valid_percent) {
            lanes = COMMIT_WIDTH == 2 && queue.size() > 1 && queue[0].kind != KIND_AMO && roll(4) != 0 ? 2 : 1;
            for (int lane = 0; lane < lanes; lane++) {
                const SbOp& op = queue[lane];
                put(dut->sq_sb_valid, lane, 1, 1);
                put(dut->sq_sb_kind, 2 * lane, 2, op.kind);
                put(dut->sq_sb_amo_op, 4 * lane, 4, op.amo_op);
                put(dut->sq_sb_addr, 48 * lane, 48, op.addr);
                put(dut->sq_sb_size, 2 * lane, 2, op.size);
                put(dut->sq_sb_data, 64 * lane, 64, op.data);
                if (op.kind == KIND_AMO && lane == 0) {
                    lanes = 1;
                    break;
                }
                if (lane == 0 && COMMIT_WIDTH == 2 && queue.size() > 1 && queue[1].kind == KIND_AMO) {
                    lanes = 1;
                    put(dut->sq_sb_valid, 1, 1, 0);
                    break;
                }
            }
        }

        // searches
        Search issued[LOAD_PORTS];
        dut->fwd_sb_valid = 0;
        for (int port = 0; port < LOAD_PORTS; port++) {
            if ((int)roll(100) >= search_percent || search_lines.empty()) continue;
            int size = (int)roll(4);
            uint64_t addr = (search_lines[roll(search_lines.size())] << 6) | (roll(64) & ~((1ull << size) - 1));
            put(dut->fwd_sb_valid, port, 1, 1);
            put(dut->fwd_sb_addr, 48 * port, 48, addr);
            put(dut->fwd_sb_size, 2 * port, 2, size);
            issued[port].valid = true;
            issued[port].addr = addr;
        }
        dut->fwd_sb_seal = (int)roll(1000) < fwd_seal_percent * 10;
        dut->cfg_seal_req = seal_req_now || (int)roll(1000) < seal_req_percent * 10;
        seal_req_now = false;
        apply_config();
        drive_group();
        dut->eval();

        // old-epoch flag, from the entries held before this cycle's updates
        bool old_expected = false;
        for (const SbEntry& entry : model.entries) old_expected |= entry.epoch != model.cfg.epoch;
        if ((bool)dut->sb_old_epoch != old_expected)
            result.fail(std::string("old-epoch flag ") + (old_expected ? "low" : "high") + " in cycle " +
                        std::to_string(cycle));
        if (dut->sb_old_epoch) old_epoch_cycles++;
        if (old_epoch_seen && !dut->sb_old_epoch) old_epoch_fall = cycle;
        old_epoch_seen = dut->sb_old_epoch;

        // transfers of the previous cycle, with their merge flags
        if (getenv("SB_TRACE") && (dut->cfg_seal_req || dut->fwd_sb_seal || dut->grp_sb_done))
            printf("trace %ld seal_req %d fwd_seal %d done %d\n", cycle, dut->cfg_seal_req, dut->fwd_sb_seal,
                   dut->grp_sb_done);
        model.note_cycle(cycle);
        // a change of rank modulus or narrow mode seals as the pulse does
        if (dut->cfg_seal_req || config_moved) {
            config_moved = false;
            model.seal_all();
            model.last_seal_event = cycle;
        }
        for (size_t lane = 0; lane < accepted_last.size(); lane++) {
            bool merged = get(dut->sb_ev_merge, (int)lane, 1) != 0;
            model.apply(accepted_last[lane], merged, cycle);
        }
        // searches of this cycle see the model after those transfers
        for (int port = 0; port < LOAD_PORTS; port++)
            if (issued[port].valid) model.search(issued[port].addr, (int)get(dut->fwd_sb_size, 2 * port, 2),
                                                 issued[port].mask, issued[port].data);

        // results of the previous cycle's searches
        for (int port = 0; port < LOAD_PORTS; port++) {
            uint8_t mask = (uint8_t)get(dut->sb_fwd_mask, 8 * port, 8);
            uint64_t data = get(dut->sb_fwd_data, 64 * port, 64);
            const Search& expect = search_last[port];
            uint8_t want = expect.valid ? expect.mask : 0;
            if (mask != want) {
                char text[160];
                snprintf(text, sizeof text, "search mask %02x expected %02x addr %llx cycle %ld", mask, want,
                         (unsigned long long)expect.addr, cycle);
                result.fail(text);
            } else if (expect.valid) {
                for (int b = 0; b < 8; b++)
                    if ((want >> b & 1) && ((data >> (8 * b)) & 0xff) != ((expect.data >> (8 * b)) & 0xff))
                        result.fail("search data addr " + std::to_string(expect.addr));
            }
            search_last[port] = issued[port];
        }
        if ((bool)dut->sb_fwd_amo_pending != amo_expected) result.fail("amo pending flag");
        amo_expected = model.amo_present();

        if (dut->fwd_sb_seal) model.last_seal_event = cycle;
        observe_group();

        // this cycle's transfers
        accepted_last.clear();
        uint64_t ready = get(dut->sb_sq_ready, 0, COMMIT_WIDTH);
        for (int lane = 0; lane < COMMIT_WIDTH; lane++) {
            if (get(dut->sq_sb_valid, lane, 1) && (ready >> lane & 1)) {
                accepted_last.push_back(queue.front());
                if (queue.front().kind == KIND_STORE) stores_sent++;
                if (queue.front().kind == KIND_AMO) amo_in_flight = true;
                queue.pop_front();
            }
        }
        if ((ready >> 1 & 1) && !(ready & 1)) result.fail("ready on lane 1 without lane 0");
        tick();
        check_errors();
    }

    // seal and drain everything still held
    void drain(int limit) {
        for (int k = 0; k < limit && (!queue.empty() || !accepted_last.empty() || !model.entries.empty() ||
                                       grp_state != 0);
             k++) {
            if (queue.empty() && k % 16 == 0) seal_req_now = true;
            step(true);
        }
        if (!queue.empty() || !model.entries.empty()) result.fail("not drained");
    }
};

static int passed = 0;
static int failed = 0;

static void report(const std::string& name, const Result& result, const std::string& extra = "") {
    if (result.pass) {
        passed++;
        printf("PASS %s%s%s\n", name.c_str(), extra.empty() ? "" : " ", extra.c_str());
    } else {
        failed++;
        printf("FAIL %s: %s\n", name.c_str(), result.note.c_str());
    }
    fflush(stdout);
}

static SbOp store(uint64_t line, int offset, int size, uint64_t data) {
    SbOp op;
    op.kind = KIND_STORE;
    op.addr = (line << 6) | (uint64_t)offset;
    op.size = size;
    op.data = data;
    return op;
}

// P and R share a rank; stores P, Q, P, R, Q
static void test_dr1() {
    Bench bench(1);
    bench.model.cfg.mode = MODE_GROUPS;
    bench.model.cfg.rank_bits = 8;
    bench.model.cfg.drain_timer = 1000;
    bench.model.cfg.watermark = SB_ENTRIES;
    bench.reset(3);
    bench.search_percent = 0;
    bench.fwd_seal_percent = 0;
    bench.done_delay_max = 0;
    bench.valid_percent = 100;
    const uint64_t p = 0x1100, q = 0x1101, r = 0x1200;
    std::vector<uint64_t> lines = {p, q, p, r, q};
    for (size_t k = 0; k < lines.size(); k++) {
        bench.queue.push_back(store(lines[k], 8 * (int)k, 3, 0x1111111111111111ull * (k + 1)));
        bench.step(true);
        bench.step(false);
        bench.step(false);
    }
    std::vector<int> merged = bench.model.merge_log;
    std::vector<int> expect = {0, 0, 1, 0, 0};
    if (merged != expect) bench.result.fail("merge flags differ from P, Q, P, R, Q rules");
    bench.drain(200);
    for (auto& group : bench.drained_lines) {
        bool has_p = false, has_r = false;
        for (auto line : group) {
            has_p |= line == p;
            has_r |= line == r;
        }
        if (has_p && has_r) bench.result.fail("a group holds P and R");
    }
    if (bench.drained_lines.size() < 2) bench.result.fail("P, Q and R drained in fewer than two groups");
    report("dr1_rank_conflict", bench.result);
}

// two stores to one line in one cycle
static void test_pair() {
    Bench bench(2);
    bench.model.cfg.mode = MODE_GROUPS;
    bench.model.cfg.drain_timer = 1000;
    bench.model.cfg.watermark = SB_ENTRIES;
    bench.reset(3);
    bench.search_percent = 0;
    bench.valid_percent = 100;
    bench.fwd_seal_percent = 0;
    bench.queue.push_back(store(0x40, 0, 3, 0x0807060504030201ull));
    bench.queue.push_back(store(0x40, 4, 2, 0xddccbbaaull));
    bench.step(true);
    if (COMMIT_WIDTH == 1) bench.step(true);
    bench.step(false);
    std::vector<int> expect = {0, 1};
    if (bench.model.merge_log != expect) bench.result.fail("second store did not merge into the first one's entry");
    // doubleword search sees the younger bytes
    bench.search_lines = {0x40};
    bench.search_percent = 100;
    for (int k = 0; k < 20; k++) bench.step(false);
    bench.search_percent = 0;
    bench.drain(200);
    if (bench.lines_drained != 1) bench.result.fail("expected one line item");
    report("same_line_one_cycle", bench.result);
}

// 8-byte stores cycling over four lines at the reset drain timer and watermark
static void test_four_lines() {
    Bench bench(3);
    bench.model.cfg.mode = MODE_GROUPS;
    bench.model.cfg.drain_timer = 64;
    bench.model.cfg.watermark = SB_ENTRIES * 3 / 4;
    bench.reset(3);
    bench.search_percent = 20;
    bench.fwd_seal_percent = 0;
    bench.valid_percent = 100;
    bench.done_delay_max = 2;
    std::vector<uint64_t> lines = {0x2000, 0x2001, 0x2002, 0x2003};
    bench.search_lines = lines;
    const int total = 4096;
    for (int k = 0; k < total; k++) {
        int line = k % 4;
        int dword = (k / 4) % 8;
        bench.queue.push_back(store(lines[line], 8 * dword, 3, 0x0101010101010101ull * (uint64_t)(k & 0xff)));
    }
    long cycles = 0;
    while (!bench.queue.empty() && cycles < 20 * total) {
        bench.step(true);
        cycles++;
    }
    bench.drain(500);
    double per_store = (double)bench.lines_drained / total;
    char text[160];
    snprintf(text, sizeof text, "lines %ld for %d stores (%.4f a store, %.2f stores a cycle)", bench.lines_drained,
             total, per_store, (double)total / cycles);
    if (bench.lines_drained * 8 > total) bench.result.fail(std::string("more than one line write per eight stores: ") + text);
    report("four_line_stream", bench.result, text);
}

// Sequential 8-byte stores with a slow drain keep the SB above the watermark.
// Reaching the watermark must seal once, not every store into its own entry.
static void test_sequential_watermark() {
    Bench bench(4);
    bench.model.cfg.mode = MODE_GROUPS;
    bench.model.cfg.drain_timer = 64;
    bench.model.cfg.watermark = SB_ENTRIES * 3 / 4;
    bench.reset(3);
    bench.search_percent = 0;
    bench.fwd_seal_percent = 0;
    bench.valid_percent = 100;
    bench.done_delay_min = 60;
    bench.done_delay_max = 60;
    const int total = 1024;
    for (int k = 0; k < total; k++)
        bench.queue.push_back(store(0x6000 + (uint64_t)(k / 8 % 128), 8 * (k % 8), 3, 0x0101010101010101ull * (uint64_t)k));
    long cycles = 0;
    while (!bench.queue.empty() && cycles < 100 * total) {
        bench.step(true);
        cycles++;
    }
    bench.drain(SB_ENTRIES * 200);
    char text[160];
    snprintf(text, sizeof text, "lines %ld groups %ld for %d stores (%.2f stores a cycle)", bench.lines_drained,
             bench.groups_drained, total, (double)total / cycles);
    // every seal may split one line, so a group can add one line to the eight stores a line
    if (bench.lines_drained * 4 > total) bench.result.fail(std::string("stores stopped merging: ") + text);
    if (bench.groups_drained * 2 > bench.lines_drained) bench.result.fail(std::string("groups of few lines: ") + text);
    report("sequential_at_watermark", bench.result, text);
}

// random streams in one mode
static void test_random(const std::string& name, int mode, int narrow, int rank_bits, uint64_t seed, int ops,
                        bool conflicts) {
    Bench bench(seed);
    bench.model.cfg.mode = mode;
    bench.model.cfg.narrow = narrow;
    bench.model.cfg.rank_bits = rank_bits;
    bench.model.cfg.drain_timer = 8 + (int)(seed % 40);
    bench.model.cfg.watermark = SB_ENTRIES * 3 / 4;
    bench.model.cfg.epoch = (int)(seed % 4);
    bench.reset(3);
    bench.seal_req_percent = 1;
    std::vector<uint64_t> lines;
    for (int k = 0; k < 10; k++) lines.push_back(0x3000 + k);
    if (conflicts)
        for (int k = 1; k < 5; k++) lines.push_back(0x3000 + k + ((uint64_t)k << rank_bits));
    bench.search_lines = lines;
    bench.search_lines.push_back(0x7777);
    for (int k = 0; k < ops; k++) {
        bench.queue.push_back(bench.random_op(lines, 2, 1));
        if (bench.queue.size() > 64) {
            for (int wait = 0; wait < 32; wait++) bench.step(true);
        }
    }
    while (!bench.queue.empty() && bench.cycle < 100 * ops) bench.step(true);
    bench.drain(2000);
    char text[120];
    snprintf(text, sizeof text, "stores %ld merges %ld groups %ld lines %ld", bench.stores_sent, bench.model.merges,
             bench.groups_drained, bench.lines_drained);
    report(name, bench.result, text);
}

// amos in slots that held full lines: the lock-time merge gives the whole line
static void test_amo_reuse() {
    Bench bench(31);
    bench.model.cfg.mode = MODE_GROUPS;
    bench.reset(3);
    bench.done_delay_max = 2;
    std::vector<uint64_t> lines;
    for (int k = 0; k < SB_ENTRIES; k++) lines.push_back(0x4000 + k);
    bench.search_lines = lines;
    bench.search_percent = 60;
    for (uint64_t line : lines)
        for (int dword = 0; dword < 8; dword++)
            bench.queue.push_back(store(line, 8 * dword, 3, 0x0101010101010101ull * (uint64_t)(dword + 1)));
    while (!bench.queue.empty()) bench.step(true);
    bench.drain(2000);
    for (int k = 0; k < SB_ENTRIES + 3; k++) {
        SbOp op;
        op.kind = KIND_AMO;
        op.amo_op = k % 9;
        op.size = 2 + k % 2;
        op.addr = (lines[k % SB_ENTRIES] << 6) | (uint64_t)((8 * k + 4 * (k % 2 == 0)) & 63);
        op.data = 0x1234 + (uint64_t)k;
        bench.queue.push_back(op);
        if (k % 3 == 0) bench.queue.push_back(store(lines[(k + 1) % SB_ENTRIES], 8 * (k % 8), 3, 0xabcdull + k));
    }
    while (!bench.queue.empty()) bench.step(true);
    bench.drain(2000);
    report("amo_reused_slot", bench.result);
}

// mode and epoch changes between bursts, each sealed by a request
static void test_mode_changes(uint64_t seed) {
    Bench bench(seed);
    bench.model.cfg.mode = MODE_GROUPS;
    bench.model.cfg.rank_bits = 6;
    bench.reset(3);
    std::vector<uint64_t> lines;
    for (int k = 0; k < 12; k++) lines.push_back(0x500 + k * 17);
    bench.search_lines = lines;
    for (int phase = 0; phase < 12; phase++) {
        for (int k = 0; k < 100; k++) bench.queue.push_back(bench.random_op(lines, 1, 0));
        while (!bench.queue.empty()) bench.step(true);
        bench.step(false);
        bench.model.cfg.mode = (int)bench.roll(3);
        bench.model.cfg.narrow = (int)bench.roll(2);
        bench.model.cfg.epoch = (bench.model.cfg.epoch + 1) % 4;
        bench.seal_req_now = true;
        bench.step(false);
    }
    bench.drain(2000);
    report("mode_changes", bench.result);
}

// reset in mid-traffic, then a transfer in the first cycle after it
static void test_reset() {
    Bench bench(77);
    bench.model.cfg.mode = MODE_GROUPS;
    bench.reset(3);
    std::vector<uint64_t> lines = {0x10, 0x11, 0x12, 0x13, 0x14};
    bench.search_lines = lines;
    for (int k = 0; k < 200; k++) bench.queue.push_back(bench.random_op(lines, 2, 0));
    for (int k = 0; k < 150; k++) bench.step(true);
    bench.queue.clear();
    bench.reset(2);
    bench.dut->eval();
    if (get(bench.dut->sb_sq_ready, 0, 1) == 0) bench.result.fail("not ready in the first cycle after reset");
    if (bench.dut->sb_grp_valid) bench.result.fail("head item valid after reset");
    bench.queue.push_back(store(0x99, 0, 3, 0x1234));
    bench.valid_percent = 100;
    bench.step(true);
    if (!bench.queue.empty()) bench.result.fail("transfer refused in the first cycle after reset");
    for (int k = 0; k < 100; k++) bench.queue.push_back(bench.random_op(lines, 2, 0));
    while (!bench.queue.empty()) bench.step(true);
    bench.drain(1000);
    report("reset_mid_traffic", bench.result);
}


// begin an epoch the way the configuration block does: seal pulse and new epoch together
static void next_epoch(Bench& bench) {
    bench.model.cfg.epoch = (bench.model.cfg.epoch + 1) % 4;
    bench.seal_req_now = true;
}

static Bench* quiet_bench(uint64_t seed, int mode, int narrow) {
    Bench* bench = new Bench(seed);
    bench->model.cfg.mode = mode;
    bench->model.cfg.narrow = narrow;
    bench->model.cfg.drain_timer = 1000;
    bench->model.cfg.watermark = SB_ENTRIES;
    bench->reset(3);
    bench->search_percent = 0;
    bench->fwd_seal_percent = 0;
    bench->valid_percent = 100;
    bench->done_delay_max = 0;
    return bench;
}

// a store that meets the epoch change in the entry stage or in the acceptance stage
// takes a new entry, and a later store of the new epoch merges into that one
static void test_epoch_no_merge(bool at_acceptance) {
    std::unique_ptr<Bench> bench(quiet_bench(41 + at_acceptance, MODE_GROUPS, 0));
    const uint64_t line = 0x700;
    bench->queue.push_back(store(line, 0, 3, 0x1111));
    bench->step(true);
    bench->step(false);
    bench->step(false);
    // hold the old entry in the sb so the flag stays high
    bench->done_delay_min = 20;
    bench->done_delay_max = 20;
    bench->queue.push_back(store(line, 8, 3, 0x2222));
    if (at_acceptance) {
        next_epoch(*bench);
        bench->step(true);
    } else {
        bench->step(true);
        next_epoch(*bench);
        bench->step(false);
    }
    bench->step(false);
    bench->queue.push_back(store(line, 16, 3, 0x3333));
    bench->step(true);
    bench->step(false);
    std::vector<int> expect = {0, 0, 1};
    if (bench->model.merge_log != expect) bench->result.fail("merge flags across the epoch change");
    if (bench->model.entries.size() != 2 || bench->model.entries[0].epoch == bench->model.entries[1].epoch)
        bench->result.fail("expected one entry in each epoch");
    long start = bench->cycle;
    bench->drain(200);
    if (bench->old_epoch_cycles == 0) bench->result.fail("old-epoch flag never seen high");
    if (bench->old_epoch_fall < start) bench->result.fail("old-epoch flag did not fall in the drain");
    report(at_acceptance ? "epoch_no_merge_acceptance" : "epoch_no_merge_entry", bench->result);
}

// an epoch change seals the open region as one batch of the old epoch
static void test_epoch_seal() {
    std::unique_ptr<Bench> bench(quiet_bench(43, MODE_GROUPS, 0));
    bench->done_delay_min = 4;
    bench->done_delay_max = 4;
    const int lines = GROUP_LINES / 2;
    for (int k = 0; k < lines; k++) bench->queue.push_back(store(0x800 + k, 0, 3, 0x10 + k));
    while (!bench->queue.empty()) bench->step(true);
    bench->step(false);
    bench->step(false);
    if (bench->dut->sb_grp_valid) bench->result.fail("group shown before the change");
    next_epoch(*bench);
    for (int k = 0; k < lines; k++) bench->queue.push_back(store(0x800 + k, 8, 3, 0x20 + k));
    while (!bench->queue.empty()) bench->step(true);
    bench->step(false);
    for (int merged : bench->model.merge_log)
        if (merged) bench->result.fail("a store merged across the epoch change");
    bench->drain(400);
    if (bench->drained_lines.empty() || (int)bench->drained_lines[0].size() != lines)
        bench->result.fail("old region not drained as one group");
    report("epoch_seal", bench->result);
}

// changes in mid-traffic as the configuration block runs them: new epoch and seal, narrow
// mode when the modulus moves, the new modulus once no old entry is left, commit later
static void test_change_sequence(const std::string& name, int mode, uint64_t seed) {
    Bench bench(seed);
    bench.model.cfg.mode = mode;
    bench.model.cfg.narrow = 0;
    bench.model.cfg.rank_bits = 8;
    bench.model.cfg.drain_timer = 8 + (int)(seed % 40);
    bench.model.cfg.watermark = SB_ENTRIES * 3 / 4;
    bench.reset(3);
    bench.done_delay_max = 8;
    std::vector<uint64_t> lines;
    for (int k = 0; k < 10; k++) lines.push_back(0x3000 + k);
    for (int k = 1; k < 5; k++) lines.push_back(0x3000 + k + ((uint64_t)k << 6));
    bench.search_lines = lines;
    const int ops = 3000;
    for (int k = 0; k < ops; k++) bench.queue.push_back(bench.random_op(lines, 1, 1));
    int pending_rank = -1;
    long changes = 0;
    long next_change = 50;
    long commit_at = -1;
    while (!bench.queue.empty() && bench.cycle < 100 * ops) {
        bool old = false;
        for (const SbEntry& entry : bench.model.entries) old |= entry.epoch != bench.model.cfg.epoch;
        if (pending_rank >= 0 && !old) {
            if (pending_rank != bench.model.cfg.rank_bits) bench.config_moved = true;
            bench.model.cfg.rank_bits = pending_rank;
            pending_rank = -1;
            commit_at = bench.cycle + 20 + (long)bench.roll(60);
        } else if (pending_rank < 0 && commit_at >= 0 && bench.cycle >= commit_at) {
            bench.model.cfg.narrow = 0;
            bench.seal_req_now = true;
            commit_at = -1;
        } else if (pending_rank < 0 && bench.cycle >= next_change) {
            int rank = bench.roll(2) ? 6 : 8;
            next_epoch(bench);
            if (rank != bench.model.cfg.rank_bits) bench.model.cfg.narrow = 1;
            pending_rank = rank;
            changes++;
            next_change = bench.cycle + 30 + (long)bench.roll(120);
        }
        bench.step(true);
    }
    if (pending_rank >= 0) {
        bench.drain(2000);
        bench.model.cfg.rank_bits = pending_rank;
    }
    bench.drain(2000);
    char text[120];
    snprintf(text, sizeof text, "changes %ld merges %ld groups %ld old-epoch cycles %ld", changes, bench.model.merges,
             bench.groups_drained, bench.old_epoch_cycles);
    if (changes < 10) bench.result.fail(std::string("too few changes: ") + text);
    report(name, bench.result, text);
}

// P, Q, P, P: merges only into the youngest entry, every group one line
static void test_youngest_rule(const std::string& name, int mode, int narrow) {
    std::unique_ptr<Bench> bench(quiet_bench(47, mode, narrow));
    const uint64_t p = 0x900, q = 0x901;
    std::vector<uint64_t> order = {p, q, p, p};
    for (size_t k = 0; k < order.size(); k++) {
        bench->queue.push_back(store(order[k], 8 * (int)k, 3, 0x4444 + k));
        bench->step(true);
        bench->step(false);
    }
    std::vector<int> expect = {0, 0, 0, mode == MODE_NONE ? 0 : 1};
    if (bench->model.merge_log != expect) bench->result.fail("merge flags differ from the youngest-entry rule");
    bench->drain(200);
    for (auto& group : bench->drained_lines)
        if (group.size() != 1) bench->result.fail("a group of more than one line");
    report(name, bench->result);
}

int main(int argc, char** argv) {
    g_argc = argc;
    g_argv = argv;
    test_dr1();
    test_pair();
    test_four_lines();
    test_sequential_watermark();
    for (uint64_t seed = 11; seed < 14; seed++) {
        test_random("random_none_" + std::to_string(seed), MODE_NONE, 0, 8, seed, 1500, true);
        test_random("random_youngest_" + std::to_string(seed), MODE_YOUNGEST, 0, 8, seed, 1500, true);
        test_random("random_groups_" + std::to_string(seed), MODE_GROUPS, 0, 8, seed, 3000, true);
        test_random("random_narrow_" + std::to_string(seed), MODE_GROUPS, 1, 8, seed, 1500, true);
        test_random("random_groups_rank4_" + std::to_string(seed), MODE_GROUPS, 0, 4, seed + 100, 3000, true);
    }
    test_amo_reuse();
    test_mode_changes(5);
    test_reset();
    test_epoch_no_merge(false);
    test_epoch_no_merge(true);
    test_epoch_seal();
    test_youngest_rule("narrow_youngest_only", MODE_GROUPS, 1);
    test_youngest_rule("youngest_mode_rule", MODE_YOUNGEST, 0);
    test_youngest_rule("no_coalescing_rule", MODE_NONE, 0);
    test_change_sequence("change_sequence_groups", MODE_GROUPS, 51);
    test_change_sequence("change_sequence_youngest", MODE_YOUNGEST, 52);
    test_change_sequence("change_sequence_none", MODE_NONE, 53);
    printf("%d passed, %d failed\n", passed, failed);
    return failed == 0 ? 0 : 1;
}
