#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vhbc_addr_map.h"
#include "verilated.h"

// BUILD GEOMETRY
#ifdef HBC_SMALL
static const int NUM_STACKS = 1;
static const int PC_W = 4;
static const int DEV_LINE_W = 27;
static const char* BUILD_NAME = "small";
#else
static const int NUM_STACKS = 2;
static const int PC_W = 5;
static const int DEV_LINE_W = 29;
static const char* BUILD_NAME = "large";
#endif

static const int NUM_REGIONS = 8;
static const int ENTRIES = 64;
static const int SLOTS = 128;
static const int SLOT_W = 7;
static const int ENTRY_W = SLOT_W + 1;
static const int STACK_LINE_W = PC_W + 4 + 15 + 4;
static const int REGION_STACK_W = STACK_LINE_W + 8 + 7;
static const int REGION_CFG_W = 1 + 5 + DEV_LINE_W;
static const int BOFF_W = DEV_LINE_W - 6;
static const int TAG_W = 7;
static const int TAGS = 1 << TAG_W;

// mig_state field positions, lowest bit first
static const int MS_EPOCH = 0;
static const int MS_HOLD_TOP = 1;
static const int MS_HOLD_VALID = MS_HOLD_TOP + BOFF_W;
static const int MS_PTR = MS_HOLD_VALID + 1;
static const int MS_DONE = MS_PTR + BOFF_W;
static const int MS_BUCKET = MS_DONE + 64;
static const int MS_REGION = MS_BUCKET + 6;
static const int MS_ACTIVE = MS_REGION + 3;

// out_req field positions, lowest bit first
static const int OR_TAG = 1;
static const int OR_COL = OR_TAG + TAG_W;
static const int OR_ROW = OR_COL + 4;
static const int OR_BANK = OR_ROW + 15;
static const int OR_PC = OR_BANK + 4;
static const int OR_WRITE = OR_PC + PC_W;

// BIT ACCESS
template <std::size_t N>
static void put_bits(VlWide<N>& port, int lsb, int width, uint64_t value) {
    for (int i = 0; i < width; i++) {
        int bit = lsb + i;
        uint32_t mask = 1u << (bit % 32);
        if ((value >> i) & 1) {
            port[bit / 32] |= mask;
        } else {
            port[bit / 32] &= ~mask;
        }
    }
}

static uint64_t field(uint64_t word, int lsb, int width) { return (word >> lsb) & ((uint64_t(1) << width) - 1); }

// LOCATION RULE
struct Entry {
    int stack = 0;
    int slot = 0;
    bool operator==(const Entry& o) const { return stack == o.stack && slot == o.slot; }
    bool operator!=(const Entry& o) const { return !(*this == o); }
};

struct Location {
    int stack, pc, bank, row, col;
    bool operator==(const Location& o) const {
        return stack == o.stack && pc == o.pc && bank == o.bank && row == o.row && col == o.col;
    }
};

static int fold_offset(uint64_t offset) {
    int folded = 0;
    for (int i = 0; i < BOFF_W; i++) {
        if ((offset >> i) & 1) folded ^= 1 << (i % 6);
    }
    return folded;
}

static Location locate(uint64_t stack_base, int size_log2, const Entry& entry, uint64_t offset) {
    uint64_t a = (stack_base + (uint64_t(entry.slot) << (size_log2 - 6)) + offset) & ((uint64_t(1) << STACK_LINE_W) - 1);
    Location loc;
    loc.stack = entry.stack;
    loc.col = int(a & 15);
    loc.row = int((a >> (PC_W + 8)) & 0x7FFF);
    int pc_fold = 0;
    int bank_fold = 0;
    for (int i = 0; i < 15; i++) {
        pc_fold ^= ((loc.row >> i) & 1) << (i % PC_W);
        bank_fold ^= ((loc.row >> ((i + 7) % 15)) & 1) << (i % 4);
    }
    loc.pc = int((a >> 4) & ((1 << PC_W) - 1)) ^ pc_fold;
    loc.bank = int((a >> (PC_W + 4)) & 15) ^ bank_fold;
    return loc;
}

// ENGINE STATE AS THE MAP SEES IT
struct MigState {
    bool active = false;
    int region = 0;
    int bucket = 0;
    uint64_t done = 0;
    uint64_t ptr = 0;
    bool hold_valid = false;
    uint64_t hold_top = 0;
};

// BENCH
// Region 2 migrates and region 5 never does. Both are 1024 lines, so a bucket has 16 offsets.
struct Sent {
    bool is_write;
    Location expect;
};

struct Bench {
    std::unique_ptr<VerilatedContext> ctx;
    std::unique_ptr<Vhbc_addr_map> top;
    std::mt19937_64 rng;
    uint64_t cycle = 0;
    int errors = 0;
    std::string test_name;

    const int region = 2;
    const int other = 5;
    int size_log2 = 10;
    uint64_t base = uint64_t(3) << 10;
    const int other_size_log2 = 10;
    const uint64_t other_base = uint64_t(9) << 10;
    uint64_t stack_base[NUM_REGIONS][2] = {};
    Entry cur[NUM_REGIONS][ENTRIES];
    Entry stage[ENTRIES];
    MigState ms;

    std::map<int, Sent> in_flight;  // by tag
    int next_tag = 0;
    int sent = 0;
    int received = 0;
    bool out_stall = false;

    explicit Bench(uint64_t seed) : rng(seed) {
        ctx.reset(new VerilatedContext);
        const char* args[] = {"map_swap_tb", "+verilator+rand+reset+2"};
        ctx->commandArgs(2, args);
        ctx->randSeed(int(seed & 0x7fffffff));
        ctx->errorLimit(1000000);
        top.reset(new Vhbc_addr_map(ctx.get()));
        for (int r = 0; r < NUM_REGIONS; r++) {
            for (int s = 0; s < NUM_STACKS; s++) stack_base[r][s] = uint64_t(r * 4 + s + 1) << 12;
        }
    }

    int rand_int(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng); }
    bool chance(int pct) { return rand_int(0, 99) < pct; }
    uint64_t offsets() const { return uint64_t(1) << (size_log2 - 6); }

    void fail(const char* what, uint64_t detail = 0) {
        if (errors < 10) {
            std::printf("  [%s] cycle %llu: %s (%llu)\n", test_name.c_str(), (unsigned long long)cycle, what,
                        (unsigned long long)detail);
        }
        errors++;
    }

    // TABLES
    // The current table takes distinct random slots, and every bucket of the set moves to a slot
    // that no current entry uses.
    void new_tables(uint64_t moving) {
        std::vector<Entry> pool;
        for (int s = 0; s < NUM_STACKS; s++) {
            for (int slot = 0; slot < SLOTS; slot++) pool.push_back(Entry{s, slot});
        }
        std::shuffle(pool.begin(), pool.end(), rng);
        size_t next = 0;
        for (int b = 0; b < ENTRIES; b++) cur[region][b] = pool[next++];
        for (int b = 0; b < ENTRIES; b++) stage[b] = ((moving >> b) & 1) ? pool[next++] : cur[region][b];
        for (int b = 0; b < ENTRIES; b++) cur[other][b] = Entry{b % NUM_STACKS, b / NUM_STACKS};
    }

    void drive_config() {
        for (int r = 0; r < NUM_REGIONS; r++) {
            bool enabled = (r == region) || (r == other);
            uint64_t b = (r == region) ? base : (r == other) ? other_base : 0;
            put_bits(top->cfg_region, r * REGION_CFG_W, DEV_LINE_W, b);
            put_bits(top->cfg_region, r * REGION_CFG_W + DEV_LINE_W, 5, uint64_t(r == other ? other_size_log2 : size_log2));
            put_bits(top->cfg_region, r * REGION_CFG_W + DEV_LINE_W + 5, 1, enabled);
            for (int i = 0; i < ENTRIES; i++) {
                put_bits(top->cfg_cur_table, (r * ENTRIES + i) * ENTRY_W, SLOT_W, uint64_t(cur[r][i].slot));
                put_bits(top->cfg_cur_table, (r * ENTRIES + i) * ENTRY_W + SLOT_W, 1, uint64_t(cur[r][i].stack));
            }
            for (int s = 0; s < NUM_STACKS; s++) {
                int lsb = (r * NUM_STACKS + s) * REGION_STACK_W;
                put_bits(top->cfg_region_stack, lsb, 7, uint64_t(ENTRIES / NUM_STACKS));
                put_bits(top->cfg_region_stack, lsb + 7, 8, uint64_t(SLOTS));
                put_bits(top->cfg_region_stack, lsb + 15, STACK_LINE_W, stack_base[r][s]);
            }
        }
        for (int i = 0; i < ENTRIES; i++) {
            put_bits(top->cfg_stage_table, i * ENTRY_W, SLOT_W, uint64_t(stage[i].slot));
            put_bits(top->cfg_stage_table, i * ENTRY_W + SLOT_W, 1, uint64_t(stage[i].stack));
        }
        top->cfg_mig_region = region;

        put_bits(top->mig_state, MS_EPOCH, 1, 0);
        put_bits(top->mig_state, MS_HOLD_TOP, BOFF_W, ms.hold_top);
        put_bits(top->mig_state, MS_HOLD_VALID, 1, ms.hold_valid);
        put_bits(top->mig_state, MS_PTR, BOFF_W, ms.ptr);
        put_bits(top->mig_state, MS_DONE, 64, ms.done);
        put_bits(top->mig_state, MS_BUCKET, 6, uint64_t(ms.bucket));
        put_bits(top->mig_state, MS_REGION, 3, uint64_t(ms.region));
        put_bits(top->mig_state, MS_ACTIVE, 1, ms.active);
    }

    // REQUESTS
    // The test names the entry a request must end at, whatever cycle it leaves the map in.
    struct Pick {
        bool valid = false;
        bool is_write = false;
        uint64_t line = 0;
        Location expect{};
    };

    Pick other_request() {
        Pick p;
        int b = rand_int(0, ENTRIES - 1);
        uint64_t o = uint64_t(rand_int(0, (1 << (other_size_log2 - 6)) - 1));
        p.valid = true;
        p.is_write = chance(60);
        p.line = other_base + ((o << 6) | uint64_t(b ^ fold_offset(o)));
        p.expect = locate(stack_base[other][cur[other][b].stack], other_size_log2, cur[other][b], o);
        return p;
    }

    Pick region_request(int b, uint64_t o, const Entry& entry) {
        Pick p;
        p.valid = true;
        p.is_write = chance(75);
        p.line = base + ((o << 6) | uint64_t(b ^ fold_offset(o)));
        p.expect = locate(stack_base[region][entry.stack], size_log2, entry, o);
        return p;
    }

    // CYCLE
    // Outputs are sampled before the edge, so a handshake is the state of this cycle.
    void step(const Pick& pick) {
        drive_config();
        top->out_ready = out_stall ? 0 : (chance(85) ? ((1 << NUM_STACKS) - 1) : 0);

        bool send = pick.valid && in_flight.size() < size_t(TAGS) && !in_flight.count(next_tag);
        top->in_valid = send;
        uint64_t req = 0;
        if (send) {
            req = (uint64_t(pick.is_write) << (DEV_LINE_W + TAG_W)) | (pick.line << TAG_W) | uint64_t(next_tag);
        }
        top->in_req = req;
        for (int w = 0; w < 18; w++) top->in_line[w] = uint32_t(rng());
        top->clk = 0;
        top->eval();

        if (send && top->in_ready) {
            in_flight[next_tag] = Sent{pick.is_write, pick.expect};
            next_tag = (next_tag + 1) % TAGS;
            sent++;
        }
        if (top->err_valid) fail("request fell outside every region", top->err_tag);

        uint32_t valid = top->out_valid;
        uint32_t ready = top->out_ready;
        if (valid & ready) {
            uint64_t out = top->out_req;
            int tag = int(field(out, OR_TAG, TAG_W));
            auto it = in_flight.find(tag);
            if (it == in_flight.end()) {
                fail("output with a tag not in flight", uint64_t(tag));
            } else {
                Location got;
                got.stack = (valid & 1) ? 0 : 1;
                got.col = int(field(out, OR_COL, 4));
                got.row = int(field(out, OR_ROW, 15));
                got.bank = int(field(out, OR_BANK, 4));
                got.pc = int(field(out, OR_PC, PC_W));
                if (!(got == it->second.expect)) fail("request left at the wrong location", uint64_t(tag));
                if (bool(field(out, OR_WRITE, 1)) != it->second.is_write) fail("direction changed", uint64_t(tag));
                in_flight.erase(it);
                received++;
            }
        }

        top->clk = 1;
        top->eval();
        cycle++;
    }

    void idle_cycles(int n) {
        for (int i = 0; i < n; i++) step(Pick{});
    }

    bool drain() {
        out_stall = false;
        for (int i = 0; i < 200 && !in_flight.empty(); i++) step(Pick{});
        if (!in_flight.empty()) {
            fail("requests never left the map", uint64_t(in_flight.size()));
            return false;
        }
        return true;
    }

    void reset_dut() {
        top->rst_n = 0;
        top->clk = 0;
        top->in_valid = 0;
        top->out_ready = 0;
        drive_config();
        top->eval();
        for (int i = 0; i < 4; i++) {
            top->clk = 1;
            top->eval();
            top->clk = 0;
            top->eval();
        }
        top->rst_n = 1;
        top->eval();
    }
};

static uint64_t random_moving(Bench& tb) {
    uint64_t moving = 0;
    while (moving == 0) {
        for (int b = 0; b < ENTRIES; b++) {
            if (tb.chance(40)) moving |= uint64_t(1) << b;
        }
    }
    return moving;
}

// TABLE SWAP
// The engine walks the last bucket with a hold, finishes it, selects, pulses the swap and keeps
// every bucket done for its two tail cycles, as the engine does. Host requests go only to lines
// that are already copied or held, so every one of them must end at its staging entry. The router
// stalls for 0 to 10 cycles at offsets from 6 cycles before the swap pulse to 2 after it.
static bool test_swap(Bench& tb) {
    tb.reset_dut();
    int runs = 0;
    for (int offset = -6; offset <= 2; offset++) {
        for (int stall : {0, 1, 2, 3, 4, 5, 6, 8, 10}) {
            uint64_t moving = random_moving(tb);
            int last = 63;
            while (!((moving >> last) & 1)) last--;
            tb.new_tables(moving);
            uint64_t ptr = uint64_t(tb.rand_int(1, int(tb.offsets()) - 4));
            uint64_t hold_top = ptr + uint64_t(tb.rand_int(0, 3));

            tb.ms = MigState{};
            tb.ms.active = true;
            tb.ms.region = tb.region;
            tb.ms.bucket = last;
            tb.ms.done = ~(uint64_t(1) << last);
            tb.ms.ptr = ptr;
            tb.ms.hold_valid = true;
            tb.ms.hold_top = hold_top;

            const int walk = 12;
            const int swap_at = walk + 1;  // cycle of the swap pulse
            const int span = swap_at + 24;
            for (int t = 0; t < span; t++) {
                if (t == walk) {
                    tb.ms.done = ~uint64_t(0);
                    tb.ms.hold_valid = false;
                    tb.ms.ptr = hold_top + 1;
                }
                if (t == swap_at + 1) {
                    for (int b = 0; b < ENTRIES; b++) tb.cur[tb.region][b] = tb.stage[b];
                }
                if (t == swap_at + 3) tb.ms.active = false;
                tb.out_stall = (t >= swap_at + offset) && (t < swap_at + offset + stall);

                Bench::Pick pick;
                if (tb.chance(10)) {
                    pick = tb.other_request();
                } else if (tb.chance(90)) {
                    int b = tb.rand_int(0, ENTRIES - 1);
                    uint64_t o;
                    if (b == last && t < walk) {
                        o = uint64_t(tb.rand_int(0, int(hold_top)));
                    } else {
                        o = uint64_t(tb.rand_int(0, int(tb.offsets()) - 1));
                    }
                    pick = tb.region_request(b, o, tb.stage[b]);
                }
                tb.step(pick);
            }
            if (!tb.drain()) return false;
            runs++;
        }
    }
    std::printf("  [%s] %d swaps, %d requests\n", tb.test_name.c_str(), runs, tb.received);
    return tb.sent == tb.received;
}

// MIGRATION START
// The staging table is written 1 to 8 cycles before the engine turns active, which is far less
// than the start check allows. The walk then opens with no hold, the pointer at 0, a stale bucket
// number and only the unmoved buckets done. No line has been copied, so every request must end at
// its current entry. The router stalls around the start as around the swap.
static bool test_start(Bench& tb) {
    tb.reset_dut();
    int runs = 0;
    for (int offset = -6; offset <= 2; offset++) {
        for (int stall : {0, 1, 2, 3, 4, 5, 6, 8, 10}) {
            uint64_t moving = random_moving(tb);
            tb.new_tables(moving);
            Entry target[ENTRIES];
            for (int b = 0; b < ENTRIES; b++) target[b] = tb.stage[b];
            for (int b = 0; b < ENTRIES; b++) tb.stage[b] = Entry{tb.rand_int(0, NUM_STACKS - 1), tb.rand_int(0, SLOTS - 1)};

            tb.ms = MigState{};
            tb.ms.region = tb.rand_int(0, 1) ? tb.region : tb.other;
            tb.ms.bucket = tb.rand_int(0, ENTRIES - 1);
            tb.ms.done = tb.chance(50) ? ~uint64_t(0) : 0;
            tb.ms.ptr = uint64_t(tb.rand_int(0, int(tb.offsets()) - 1));
            tb.ms.hold_top = uint64_t(tb.rand_int(0, int(tb.offsets()) - 1));

            const int staging_at = 8;
            const int start_at = staging_at + tb.rand_int(1, 8);
            const int span = start_at + 24;
            for (int t = 0; t < span; t++) {
                if (t == staging_at) {
                    for (int b = 0; b < ENTRIES; b++) tb.stage[b] = target[b];
                }
                if (t == start_at) {
                    tb.ms.active = true;
                    tb.ms.region = tb.region;
                    tb.ms.done = ~moving;
                    tb.ms.ptr = 0;
                    tb.ms.hold_valid = false;
                }
                tb.out_stall = (t >= start_at + offset) && (t < start_at + offset + stall);

                Bench::Pick pick;
                if (tb.chance(10)) {
                    pick = tb.other_request();
                } else if (tb.chance(90)) {
                    int b = tb.rand_int(0, ENTRIES - 1);
                    uint64_t o = uint64_t(tb.rand_int(0, int(tb.offsets()) - 1));
                    pick = tb.region_request(b, o, tb.cur[tb.region][b]);
                }
                tb.step(pick);
            }
            if (!tb.drain()) return false;
            tb.ms.active = false;
            tb.idle_cycles(2);
            runs++;
        }
    }
    std::printf("  [%s] %d starts, %d requests\n", tb.test_name.c_str(), runs, tb.received);
    return tb.sent == tb.received;
}

// LARGE REGIONS
// The swap and start tests use regions of 1,024 lines, whose bucket offsets have 4 bits, so the
// offset fold never sees two bits land on one bucket bit. Here region 2 is 2^12 to 2^20 lines with
// no migration, and every request must end at its current entry.
static bool test_large_region(Bench& tb) {
    int runs = 0;
    for (int size_log2 : {12, 14, 17, 20}) {
        tb.size_log2 = size_log2;
        tb.base = uint64_t(1) << size_log2;
        tb.new_tables(0);
        tb.ms = MigState{};
        tb.reset_dut();
        for (int t = 0; t < 600; t++) {
            tb.out_stall = tb.chance(5);
            Bench::Pick pick;
            if (tb.chance(10)) {
                pick = tb.other_request();
            } else if (tb.chance(90)) {
                int b = tb.rand_int(0, ENTRIES - 1);
                uint64_t o = uint64_t(tb.rand_int(0, int(tb.offsets()) - 1));
                pick = tb.region_request(b, o, tb.cur[tb.region][b]);
            }
            tb.step(pick);
        }
        if (!tb.drain()) return false;
        runs++;
    }
    std::printf("  [%s] %d region sizes, %d requests\n", tb.test_name.c_str(), runs, tb.received);
    return tb.sent == tb.received;
}

typedef bool (*TestFn)(Bench&);

int main(int argc, char** argv) {
    uint64_t seed = 1;
    for (int i = 1; i < argc; i++) {
        if (std::strncmp(argv[i], "--seed=", 7) == 0) seed = std::strtoull(argv[i] + 7, nullptr, 0);
    }

    struct Case {
        const char* name;
        TestFn fn;
    } cases[] = {
        {"map_swap", test_swap},
        {"map_start", test_start},
        {"map_large_region", test_large_region},
    };

    int passed = 0;
    int failed = 0;
    int index = 0;
    for (const Case& c : cases) {
        Bench tb(seed * 1000 + uint64_t(index++));
        tb.test_name = c.name;
        bool ok = c.fn(tb) && tb.errors == 0 && tb.ctx->errorCount() == 0;
        std::printf("%s mig_%s_%s (seed %llu, %llu cycles)\n", ok ? "PASS" : "FAIL", BUILD_NAME, c.name,
                    (unsigned long long)seed, (unsigned long long)tb.cycle);
        if (ok) {
            passed++;
        } else {
            failed++;
        }
        tb.top->final();
    }
    std::printf("%d passed, %d failed\n", passed, failed);
    return failed ? 1 : 0;
}
