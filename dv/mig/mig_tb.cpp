#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vhbc_migrate.h"
#include "verilated.h"

// BUILD GEOMETRY
#ifdef HBC_SMALL
static const int NUM_PORTS = 2;
static const int NUM_STACKS = 1;
static const int DEV_LINE_W = 27;
static const char* BUILD_NAME = "small";
#else
static const int NUM_PORTS = 4;
static const int NUM_STACKS = 2;
static const int DEV_LINE_W = 29;
static const char* BUILD_NAME = "large";
#endif

static const int NUM_REGIONS = 8;
static const int ENTRIES = 64;
static const int SLOTS = 128;  // per stack
static const int SLOT_W = 7;
static const int ENTRY_W = SLOT_W + 1;
static const int STACK_LINE_W = (NUM_STACKS > 1) ? 28 : 27;
static const int REGION_STACK_W = STACK_LINE_W + 8 + 7;
static const int BOFF_W = DEV_LINE_W - 6;
static const int TAG_W = 7;
static const int EPOCH_SRCS = 2 * NUM_PORTS + NUM_STACKS + 1;
static const int MIG_SRC = 2 * NUM_PORTS;
static const int HOST_RD_SRC = 0;
static const int HOST_WR_SRC = 1;
static const int WINDOW = 4;
static const int REGION_CFG_W = 1 + 5 + DEV_LINE_W;

// mig_state field positions, lowest bit first
static const int MS_EPOCH = 0;
static const int MS_HOLD_TOP = 1;
static const int MS_HOLD_VALID = MS_HOLD_TOP + BOFF_W;
static const int MS_PTR = MS_HOLD_VALID + 1;
static const int MS_DONE = MS_PTR + BOFF_W;
static const int MS_BUCKET = MS_DONE + 64;
static const int MS_REGION = MS_BUCKET + 6;
static const int MS_ACTIVE = MS_REGION + 3;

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

template <std::size_t N>
static uint64_t get_bits(const VlWide<N>& port, int lsb, int width) {
    uint64_t value = 0;
    for (int i = 0; i < width; i++) {
        int bit = lsb + i;
        if ((port[bit / 32] >> (bit % 32)) & 1) value |= uint64_t(1) << i;
    }
    return value;
}

template <typename T>
static uint64_t get_narrow(T port, int lsb, int width) {
    return (uint64_t(port) >> lsb) & ((width >= 64) ? ~uint64_t(0) : ((uint64_t(1) << width) - 1));
}

template <typename T>
static void put_narrow(T& port, int lsb, int width, uint64_t value) {
    uint64_t mask = ((uint64_t(1) << width) - 1) << lsb;
    port = T((uint64_t(port) & ~mask) | ((value << lsb) & mask));
}

// REFERENCE RULES
struct Entry {
    int stack = 0;
    int slot = 0;
    bool operator==(const Entry& o) const { return stack == o.stack && slot == o.slot; }
    bool operator!=(const Entry& o) const { return !(*this == o); }
};

static int fold_offset(uint64_t offset) {
    int folded = 0;
    for (int i = 0; i < BOFF_W; i++) {
        if ((offset >> i) & 1) folded ^= 1 << (i % 6);
    }
    return folded;
}

static uint64_t region_line(int bucket, uint64_t offset) {
    return (offset << 6) | uint64_t(bucket ^ fold_offset(offset));
}

struct MigState {
    bool active;
    int region;
    int bucket;
    uint64_t done;
    uint64_t ptr;
    bool hold_valid;
    uint64_t hold_top;
    bool epoch;
};

enum Choice { USE_CURRENT, USE_STAGING, HOLD };

static Choice choose(const MigState& s, int region, int bucket, uint64_t offset) {
    if (!s.active || region != s.region) return USE_CURRENT;
    if ((s.done >> bucket) & 1) return USE_STAGING;
    if (bucket == s.bucket && offset < s.ptr) return USE_STAGING;
    if (bucket == s.bucket && s.hold_valid && s.ptr <= offset && offset <= s.hold_top) return HOLD;
    return USE_CURRENT;
}

typedef std::array<uint32_t, 16> Line;

static uint64_t location_key(const Entry& e, uint64_t offset) {
    return (uint64_t(e.stack) << 40) | (uint64_t(e.slot) << 32) | offset;
}

// BENCH
struct Request {
    bool is_write = false;
    uint64_t line = 0;  // device line address
    int tag = 0;
    bool staging = false;
    Line data{};
    Entry entry_s3;      // host: entries read in stage 3
    Entry stage_s3;
    Entry chosen;
    bool epoch = false;
    uint64_t ready = 0;  // cycle it may move on
};

struct Bench {
    std::unique_ptr<VerilatedContext> ctx;
    std::unique_ptr<Vhbc_migrate> top;
    std::mt19937_64 rng;
    uint64_t cycle = 0;
    int errors = 0;
    std::string test_name;

    // configuration, as the register block would hold it
    int region = 2;
    int size_log2 = 10;
    uint64_t base = 0;
    bool region_enable = true;
    Entry cur[NUM_REGIONS][ENTRIES];
    Entry stage[ENTRIES];
    int rate = 25;
    int burst = 4;
    int budget = SLOTS;  // slot budget of the region on every stack

    // memory at every stack location, and the latest data per line
    std::map<uint64_t, Line> mem;
    std::map<uint64_t, Line> ref;

    // migration pipeline and routers
    std::deque<Request> mig_pre;   // before stage 4 exit
    std::deque<Request> mig_post;  // after stage 4, not admitted
    std::vector<std::pair<uint64_t, Request>> returns;
    Entry mig_cur_at_start[ENTRIES];
    Entry mig_stage_at_start[ENTRIES];
    uint64_t moving_mask = 0;

    // host pipelines: [0] reads, [1] writes
    bool host_on = true;
    struct HostPipe {
        bool s3_valid = false;
        Request s3;
        bool s4_valid = false;
        Request s4;
        std::deque<Request> post;
    } host[2];
    int host_reads_checked = 0;
    int host_writes_done = 0;

    // knobs
    int map_ready_pct = 70;
    int adm_delay_max = 6;
    int adm_pct = 60;
    int ret_delay_max = 20;
    int phantom_pct = 3;
    int phantom_busy[EPOCH_SRCS][2] = {};

    // per-line bookkeeping for the current migration
    struct LineLog {
        int copy_reads = 0;
        int copy_writes = 0;
        bool admitted = false;
        bool started = false;
        bool fenced = false;
        Line copied{};
    };
    std::map<uint64_t, LineLog> lines;  // key: region offset L
    int swaps = 0;
    int done_events = 0;
    int refused_events = 0;
    int line_events = 0;
    int last_err = 0;
    bool prev_epoch = false;
    bool prev_active = false;
    uint64_t prev_done = 0;
    bool config_dirty = true;
    bool fence_open = false;
    bool fence_cleared = false;
    uint64_t fence_line = 0;
    int tail_after_swap = -1;
    int model_tokens = 0;
    int model_rate = 0;
    int model_cap = 0;
    uint64_t starts = 0;

    explicit Bench(uint64_t seed) : rng(seed) {
        ctx.reset(new VerilatedContext);
        const char* args[] = {"mig_tb", "+verilator+rand+reset+2"};
        ctx->commandArgs(2, args);
        ctx->randSeed(int(seed & 0x7fffffff));
        // Assertion failures are counted and the test reports them, rather than stopping the run.
        ctx->errorLimit(1000000);
        top.reset(new Vhbc_migrate(ctx.get()));
    }

    int rand_int(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng); }
    bool chance(int pct) { return rand_int(0, 99) < pct; }

    void fail(const char* what, uint64_t detail = 0) {
        if (errors < 10) {
            std::printf("  [%s] cycle %llu: %s (%llu)\n", test_name.c_str(), (unsigned long long)cycle,
                        what, (unsigned long long)detail);
        }
        errors++;
    }

    uint64_t offsets() const { return uint64_t(1) << (size_log2 - 6); }

    MigState read_state() {
        MigState s;
        s.epoch = get_bits(top->mig_state, MS_EPOCH, 1);
        s.hold_top = get_bits(top->mig_state, MS_HOLD_TOP, BOFF_W);
        s.hold_valid = get_bits(top->mig_state, MS_HOLD_VALID, 1);
        s.ptr = get_bits(top->mig_state, MS_PTR, BOFF_W);
        s.done = get_bits(top->mig_state, MS_DONE, 64);
        s.bucket = int(get_bits(top->mig_state, MS_BUCKET, 6));
        s.region = int(get_bits(top->mig_state, MS_REGION, 3));
        s.active = get_bits(top->mig_state, MS_ACTIVE, 1);
        return s;
    }

    // CONFIGURATION DRIVE
    void drive_config() {
        for (int r = 0; r < NUM_REGIONS; r++) {
            uint64_t b = (r == region) ? base : 0;
            put_bits(top->cfg_region, r * REGION_CFG_W, DEV_LINE_W, b);
            put_bits(top->cfg_region, r * REGION_CFG_W + DEV_LINE_W, 5, (r == region) ? size_log2 : 10);
            put_bits(top->cfg_region, r * REGION_CFG_W + DEV_LINE_W + 5, 1, (r == region) && region_enable);
            for (int i = 0; i < ENTRIES; i++) {
                put_bits(top->cfg_cur_table, (r * ENTRIES + i) * ENTRY_W, SLOT_W, cur[r][i].slot);
                put_bits(top->cfg_cur_table, (r * ENTRIES + i) * ENTRY_W + SLOT_W, 1, cur[r][i].stack);
            }
            // home share, slot budget and base of every stack; the engine does not use them
            for (int st = 0; st < NUM_STACKS; st++) {
                int lsb = (r * NUM_STACKS + st) * REGION_STACK_W;
                put_bits(top->cfg_region_stack, lsb, 7, (r == region) ? ENTRIES / NUM_STACKS : 0);
                put_bits(top->cfg_region_stack, lsb + 7, 8, (r == region) ? budget : 0);
                put_bits(top->cfg_region_stack, lsb + 15, STACK_LINE_W, 0);
            }
        }
        for (int i = 0; i < ENTRIES; i++) {
            put_bits(top->cfg_stage_table, i * ENTRY_W, SLOT_W, stage[i].slot);
            put_bits(top->cfg_stage_table, i * ENTRY_W + SLOT_W, 1, stage[i].stack);
        }
        put_bits(top->cfg_rebal, 0, 4, burst);
        put_bits(top->cfg_rebal, 4, 10, rate);
        top->cfg_mig_region = region;
    }

    // LOCATION OF A LINE
    bool split(uint64_t line, int& bucket, uint64_t& offset) const {
        uint64_t mask = (uint64_t(1) << size_log2) - 1;
        if ((line & ~mask) != base) return false;
        uint64_t l = line - base;
        offset = l >> 6;
        bucket = int(l & 63) ^ fold_offset(offset);
        return true;
    }

    Line& at(const Entry& e, uint64_t offset) { return mem[location_key(e, offset)]; }

    Line random_line() {
        Line l;
        for (auto& w : l) w = uint32_t(rng());
        return l;
    }

    // Current tables use slots 0..31 of each stack in turn (0..63 with one stack); staging
    // tables are built per test.
    void default_tables() {
        for (int r = 0; r < NUM_REGIONS; r++) {
            for (int i = 0; i < ENTRIES; i++) {
                cur[r][i].stack = i % NUM_STACKS;
                cur[r][i].slot = i / NUM_STACKS;
            }
        }
        for (int i = 0; i < ENTRIES; i++) stage[i] = cur[region][i];
    }

    // A random slot of the stack below the budget that neither table uses.
    int free_slot(int stack) {
        std::vector<int> free;
        for (int slot = 0; slot < budget; slot++) {
            bool used = false;
            for (int i = 0; i < ENTRIES; i++) {
                used |= cur[region][i] == Entry{stack, slot} || stage[i] == Entry{stack, slot};
            }
            if (!used) free.push_back(slot);
        }
        if (free.empty()) {
            fail("no free slot for the staging table", uint64_t(stack));
            return 0;
        }
        return free[size_t(rand_int(0, int(free.size()) - 1))];
    }

    // Moves the given buckets to free slots, alternating stacks where there are two.
    void move_buckets(const std::vector<int>& buckets) {
        int k = 0;
        for (int b : buckets) {
            int s = (cur[region][b].stack + 1 + k) % NUM_STACKS;
            stage[b] = Entry{s, free_slot(s)};
            k++;
        }
    }

    void fill_memory() {
        mem.clear();
        ref.clear();
        for (int b = 0; b < ENTRIES; b++) {
            for (uint64_t o = 0; o < offsets(); o++) {
                uint64_t line = base + region_line(b, o);
                Line d = random_line();
                at(cur[region][b], o) = d;
                ref[line] = d;
            }
        }
    }

    // CYCLE
    void set_inputs() {
        top->map_ready = chance(map_ready_pct);

        // epoch occupancy from the model's own registers, plus phantom traffic
        uint64_t busy = 0;
        for (auto& r : mig_post) busy |= uint64_t(1) << (MIG_SRC * 2 + r.epoch);
        for (int p = 0; p < 2; p++) {
            int src = (p == 0) ? HOST_RD_SRC : HOST_WR_SRC;
            for (auto& r : host[p].post) busy |= uint64_t(1) << (src * 2 + r.epoch);
        }
        for (int i = 0; i < EPOCH_SRCS; i++) {
            for (int e = 0; e < 2; e++) {
                if (phantom_busy[i][e] > 0) busy |= uint64_t(1) << (i * 2 + e);
            }
        }
        put_narrow(top->epoch_busy, 0, EPOCH_SRCS * 2, busy);
        epoch_busy_now = busy;
    }
    uint64_t epoch_busy_now = 0;

    // admissions and returns decided this cycle, driven on the ports
    void drive_events(std::vector<Request>& admitted_rd, std::vector<Request>& admitted_wr) {
        top->adm_rd_valid = 0;
        top->adm_wr_valid = 0;
        top->adm_rd_tag = 0;
        top->adm_wr_tag = 0;
        top->ret_valid = 0;
        bool stack_rd_used[2] = {false, false};
        bool stack_wr_used[2] = {false, false};
        for (auto it = mig_post.begin(); it != mig_post.end();) {
            int st = it->chosen.stack;
            bool& used = it->is_write ? stack_wr_used[st] : stack_rd_used[st];
            if (it->ready <= cycle && !used && chance(adm_pct)) {
                used = true;
                if (it->is_write) {
                    put_narrow(top->adm_wr_valid, st, 1, 1);
                    put_narrow(top->adm_wr_tag, st * TAG_W, TAG_W, it->tag);
                    admitted_wr.push_back(*it);
                } else {
                    put_narrow(top->adm_rd_valid, st, 1, 1);
                    put_narrow(top->adm_rd_tag, st * TAG_W, TAG_W, it->tag);
                    admitted_rd.push_back(*it);
                }
                it = mig_post.erase(it);
            } else {
                ++it;
            }
        }
        int pick = -1;
        for (size_t i = 0; i < returns.size(); i++) {
            if (returns[i].first <= cycle && (pick < 0 || returns[i].first < returns[pick].first)) pick = int(i);
        }
        if (pick >= 0) {
            top->ret_valid = 1;
            top->ret_tag = returns[pick].second.tag;
            for (int w = 0; w < 16; w++) top->ret_data[w] = returns[pick].second.data[w];
            returns.erase(returns.begin() + pick);
        }
    }

    void tick() {
        top->clk = 0;
        top->eval();
        top->clk = 1;
        top->eval();
        cycle++;
    }

    void reset_dut(int cycles) {
        top->rst_n = 0;
        top->clk = 0;
        top->sw_start = 0;
        top->auto_start = 0;
        top->eval();
        for (int i = 0; i < cycles; i++) tick();
        top->rst_n = 1;
        top->eval();
    }

    void clear_models() {
        mig_pre.clear();
        mig_post.clear();
        returns.clear();
        for (auto& h : host) {
            h.s3_valid = false;
            h.s4_valid = false;
            h.post.clear();
        }
        std::memset(phantom_busy, 0, sizeof(phantom_busy));
        lines.clear();
        swaps = done_events = refused_events = line_events = 0;
        fence_open = false;
        prev_epoch = false;
        prev_active = false;
        tail_after_swap = -1;
        prev_done = 0;
        model_tokens = 0;
        model_rate = rate;
        model_cap = (burst == 0 ? 1 : burst) * 256;
        config_dirty = true;
        starts = 0;
    }

    // HOST TRAFFIC
    uint64_t pick_host_line(const MigState& s) {
        int b;
        uint64_t o;
        if (s.active && chance(70)) {
            b = s.bucket;
            int64_t lo = int64_t(s.ptr) - 1;
            int64_t span = int64_t(s.hold_top) + 2 - lo;
            int64_t pick = lo + rand_int(0, int(std::max<int64_t>(span, 1)));
            if (pick < 0) pick = 0;
            o = uint64_t(pick) % offsets();
        } else {
            b = rand_int(0, ENTRIES - 1);
            o = uint64_t(rand_int(0, int(offsets() - 1)));
        }
        return base + region_line(b, o);
    }

    void host_step(const MigState& s) {
        for (int p = 0; p < 2; p++) {
            HostPipe& h = host[p];

            // router admission, in order per pipeline
            if (!h.post.empty() && h.post.front().ready <= cycle && chance(60)) {
                Request r = h.post.front();
                h.post.pop_front();
                int b;
                uint64_t o;
                split(r.line, b, o);
                if (r.is_write) {
                    at(r.chosen, o) = r.data;
                    ref[r.line] = r.data;
                    host_writes_done++;
                } else {
                    if (at(r.chosen, o) != ref[r.line]) fail("host read returned stale data", r.line);
                    host_reads_checked++;
                }
            }

            // stage 4: choice against this cycle's migration state
            bool s4_leaves = false;
            if (h.s4_valid) {
                int b;
                uint64_t o;
                split(h.s4.line, b, o);
                Choice c = choose(s, region, b, o);
                check_choice(s, b, o, c);
                if (c != HOLD && h.post.size() < 4) {
                    Request r = h.s4;
                    r.chosen = (c == USE_STAGING) ? r.stage_s3 : r.entry_s3;
                    r.epoch = s.epoch;
                    r.ready = cycle + uint64_t(rand_int(1, adm_delay_max));
                    h.post.push_back(r);
                    s4_leaves = true;
                } else {
                    h.s4.entry_s3 = cur[region][b];
                    h.s4.stage_s3 = stage[b];
                }
            }
            if (s4_leaves) h.s4_valid = false;

            // stage 3: table read
            if (h.s3_valid && !h.s4_valid) {
                int b;
                uint64_t o;
                split(h.s3.line, b, o);
                h.s4 = h.s3;
                h.s4.entry_s3 = cur[region][b];
                h.s4.stage_s3 = stage[b];
                h.s4_valid = true;
                h.s3_valid = false;
            }

            if (host_on && !h.s3_valid && chance(40)) {
                h.s3 = Request();
                h.s3.is_write = (p == 1);
                h.s3.line = pick_host_line(s);
                if (h.s3.is_write) h.s3.data = random_line();
                h.s3_valid = true;
            }
        }
    }

    // A line that is held must not leave, one that leaves old must not be started,
    // and one that leaves new must already have its copy admitted.
    void check_choice(const MigState& s, int b, uint64_t o, Choice c) {
        uint64_t l = region_line(b, o);
        bool moving = (moving_mask >> b) & 1;
        auto it = lines.find(l);
        bool started = (it != lines.end()) && it->second.started;
        bool admitted = (it != lines.end()) && it->second.admitted;
        if (!moving) return;
        if (c == USE_CURRENT && started && s.active) fail("started line chose its old location", l);
        if (c == USE_STAGING && !admitted && s.active) fail("line chose its new location before its copy", l);
        if (started && !admitted && c != HOLD) fail("line in copy is not held", l);
    }

    // MIGRATION PIPELINE
    void mig_step(const MigState& s, bool map_fire) {
        if (top->map_valid && !get_narrow(top->map_req, TAG_W + DEV_LINE_W, 1)) {
            int b;
            uint64_t o;
            if (split(get_narrow(top->map_req, TAG_W, DEV_LINE_W), b, o) && !lines[region_line(b, o)].fenced) {
                fail("copy read before its fence", region_line(b, o));
            }
        }

        // stage 4 exit stamps the epoch and fixes the location
        while (!mig_pre.empty() && mig_pre.front().ready <= cycle) {
            Request r = mig_pre.front();
            mig_pre.pop_front();
            int b;
            uint64_t o;
            split(r.line, b, o);
            r.chosen = r.staging ? stage[b] : cur[region][b];
            r.epoch = s.epoch;
            r.ready = cycle + uint64_t(rand_int(1, adm_delay_max));
            mig_post.push_back(r);
        }

        if (map_fire) {
            Request r;
            uint64_t req = top->map_req;
            r.tag = int(get_narrow(req, 0, TAG_W));
            r.line = get_narrow(req, TAG_W, DEV_LINE_W);
            r.is_write = get_narrow(req, TAG_W + DEV_LINE_W, 1);
            r.staging = top->map_use_staging;
            for (int w = 0; w < 16; w++) r.data[w] = uint32_t(get_bits(top->map_line, 64 + 32 * w, 32));
            uint64_t mask = get_bits(top->map_line, 0, 64);
            int b;
            uint64_t o;
            if (!split(r.line, b, o)) {
                fail("copy request outside the region", r.line);
                return;
            }
            uint64_t l = region_line(b, o);
            LineLog& log = lines[l];
            if (!((moving_mask >> b) & 1)) fail("copy of a bucket that does not move", b);
            if (r.tag >= WINDOW) fail("copy tag outside the window", r.tag);
            if (r.is_write) {
                if (!r.staging) fail("copy write not sent to the staging entry", l);
                if (mask != ~uint64_t(0)) fail("copy write mask is not full", mask);
                if (r.data != log.copied) fail("copy write data differs from the copied line", l);
                if (log.copy_reads != 1) fail("copy write without exactly one copy read", l);
                log.copy_writes++;
                line_events++;
            } else {
                if (r.staging) fail("copy read sent to the staging entry", l);
                if (!log.started) fail("copy read before the line was started", l);
                log.copy_reads++;
                if (log.copy_reads > 1) fail("line copied twice", l);
            }
            r.ready = cycle + 2;
            mig_pre.push_back(r);
        }
    }

    void admissions(const std::vector<Request>& rd, const std::vector<Request>& wr) {
        for (const Request& r : rd) {
            int b;
            uint64_t o;
            split(r.line, b, o);
            if (r.chosen != mig_cur_at_start[b]) fail("copy read from a location other than the old one", r.line);
            Request back = r;
            back.data = at(r.chosen, o);
            lines[region_line(b, o)].copied = back.data;
            returns.push_back({cycle + uint64_t(rand_int(2, ret_delay_max)), back});
        }
        for (const Request& r : wr) {
            int b;
            uint64_t o;
            split(r.line, b, o);
            if (r.chosen != mig_stage_at_start[b]) fail("copy write to a location other than the new one", r.line);
            at(r.chosen, o) = r.data;
            lines[region_line(b, o)].admitted = true;
        }
    }

    // ENGINE OBSERVATION
    void observe(const MigState& s) {
        // line start: the epoch flips with the hold extended to the new line
        bool flip = s.active && (s.epoch != prev_epoch);
        if (flip) {
            if (fence_open && !fence_cleared) fail("epoch flipped before the previous fence cleared");
            uint64_t l = region_line(s.bucket, s.hold_top);
            LineLog& log = lines[l];
            if (log.started) fail("line started twice", l);
            log.started = true;
            if (!s.hold_valid) fail("line started without a hold");
            fence_open = true;
            fence_cleared = false;
            fence_line = l;
            starts++;
            if (model_tokens < 256) fail("line started without a rate token", model_tokens);
        }

        // token model, one cycle behind the engine like its start
        int sum = (flip ? model_tokens - 256 : model_tokens) + model_rate;
        model_tokens = std::min(sum, model_cap);
        model_rate = rate;
        model_cap = (burst == 0 ? 1 : burst) * 256;

        // fence clears in the first cycle with no old-epoch request anywhere
        if (fence_open && !fence_cleared) {
            bool old = !s.epoch;
            bool any = false;
            for (int i = 0; i < EPOCH_SRCS; i++) any |= (epoch_busy_now >> (i * 2 + old)) & 1;
            if (!any) {
                fence_cleared = true;
                lines[fence_line].fenced = true;
            }
        }

        // every line of the current bucket against the choice rule
        if (s.active && s.bucket < ENTRIES) {
            for (uint64_t o = 0; o < offsets(); o++) check_choice(s, s.bucket, o, choose(s, region, s.bucket, o));
        }
        uint64_t rose = s.done & ~prev_done;
        if (s.active && prev_active) {
            for (int b = 0; b < ENTRIES; b++) {
                if (!((rose >> b) & 1) || !((moving_mask >> b) & 1)) continue;
                for (uint64_t o = 0; o < offsets(); o++) {
                    auto it = lines.find(region_line(b, o));
                    if (it == lines.end() || !it->second.admitted) fail("bucket done before every copy was admitted", b);
                }
            }
        }
        prev_done = s.done;

        if (s.hold_valid && (s.hold_top - s.ptr) >= uint64_t(WINDOW)) fail("more than four lines in flight");

        if (top->mig_swap) {
            swaps++;
            if (s.done != ~uint64_t(0)) fail("swap with buckets left");
            for (auto& kv : lines) {
                if (kv.second.copy_writes != 1 || !kv.second.admitted) fail("swap before every copy was admitted", kv.first);
            }
            // the register block copies staging into current at this edge
            tail_after_swap = 0;
        } else if (tail_after_swap >= 0 && tail_after_swap < 2) {
            if (!s.active || s.done != ~uint64_t(0)) fail("engine left the swap tail early");
            tail_after_swap++;
        }
        if (top->evt_mig_done) done_events++;
        if (top->evt_mig_refused) {
            refused_events++;
            last_err = top->mig_err_code;
        }
        prev_epoch = s.epoch;
        prev_active = s.active;
    }

    int evt_line_count = 0;

    // One full cycle of models and DUT. Returns the state seen in the cycle.
    MigState step() {
        if (config_dirty) drive_config();
        config_dirty = false;
        set_inputs();
        std::vector<Request> adm_rd;
        std::vector<Request> adm_wr;
        drive_events(adm_rd, adm_wr);
        top->eval();

        MigState s = read_state();
        bool map_fire = top->map_valid && top->map_ready;
        observe(s);
        if (top->evt_mig_line) evt_line_count++;
        admissions(adm_rd, adm_wr);
        mig_step(s, map_fire);
        host_step(s);
        bool swap = top->mig_swap;

        // phantom requests stretch the fence
        for (int i = 0; i < EPOCH_SRCS; i++) {
            for (int e = 0; e < 2; e++) {
                if (phantom_busy[i][e] > 0) phantom_busy[i][e]--;
            }
            if (chance(phantom_pct)) phantom_busy[i][s.epoch] = rand_int(1, 12);
        }

        tick();
        top->sw_start = 0;
        if (swap) {
            for (int i = 0; i < ENTRIES; i++) cur[region][i] = stage[i];
            config_dirty = true;
        }
        return s;
    }

    void start_migration() {
        for (int i = 0; i < ENTRIES; i++) {
            mig_cur_at_start[i] = cur[region][i];
            mig_stage_at_start[i] = stage[i];
        }
        moving_mask = 0;
        if (region_enable) {
            for (int i = 0; i < ENTRIES; i++) {
                if (stage[i] != cur[region][i]) moving_mask |= uint64_t(1) << i;
            }
        }
        lines.clear();
        swaps = done_events = refused_events = 0;
        line_events = evt_line_count = 0;
        config_dirty = true;
        top->sw_start = 1;
    }

    // START CHECK EDGES
    // The check ends at the 66th edge after the cycle of sw_start, where the result code changes and
    // a refused start drops busy. MIG_STATUS[13:8] and MIG_PTR hold until then. After the step of
    // offset k the outputs show cycle k + 1.
    void step_through_check(bool refused, int code) {
        const int code_before = int(top->mig_err_code);
        const uint64_t bucket_before = top->mig_bucket;
        const uint64_t ptr_before = top->mig_ptr;
        for (int k = 0; k <= 66; k++) {
            step();
            const bool ended = (k == 66);
            if (bool(top->mig_busy) == (ended && refused)) fail("busy at the wrong edge of the start check", uint64_t(k + 1));
            if (int(top->mig_err_code) != (ended ? code : code_before)) {
                fail("result code at the wrong edge of the start check", uint64_t(k + 1));
            }
            if (bool(top->evt_mig_refused) != (ended && refused)) fail("refusal at the wrong edge", uint64_t(k + 1));
            if (top->mig_bucket != bucket_before) fail("MIG_STATUS bucket moved during the start check", uint64_t(k + 1));
            const uint64_t ptr = (ended && !refused) ? 0 : ptr_before;
            if (top->mig_ptr != ptr) fail(ended ? "MIG_PTR at the end of the start check" : "MIG_PTR moved during the start check", top->mig_ptr);
        }
    }

    // A start that moves no bucket swaps two edges after the check and ends two edges later.
    void step_to_empty_swap() {
        for (int k = 67; k <= 70; k++) {
            step();
            if (bool(top->mig_swap) != (k == 67)) fail("swap of a migration that moves nothing at the wrong edge", uint64_t(k + 1));
            if (bool(top->mig_busy) != (k < 70)) fail("busy of a migration that moves nothing ends at the wrong edge", uint64_t(k + 1));
            if (bool(top->evt_mig_done) != (k == 70)) fail("done of a migration that moves nothing at the wrong edge", uint64_t(k + 1));
        }
    }

    // Runs until the engine reports done or refusal, or the cycle limit passes.
    bool run_to_end(uint64_t limit) {
        uint64_t until = cycle + limit;
        while (cycle < until) {
            step();
            if (done_events || refused_events) {
                for (int i = 0; i < 4; i++) step();
                return true;
            }
        }
        fail("migration did not finish");
        return false;
    }

    void drain_host() {
        bool saved = host_on;
        host_on = false;
        for (int i = 0; i < 200; i++) step();
        host_on = saved;
    }

    void check_final_contents() {
        for (int b = 0; b < ENTRIES; b++) {
            for (uint64_t o = 0; o < offsets(); o++) {
                uint64_t line = base + region_line(b, o);
                if (at(cur[region][b], o) != ref[line]) {
                    fail("line content wrong at its final home", line);
                    return;
                }
            }
        }
    }

    void check_migration_done() {
        int expected = 0;
        for (int b = 0; b < ENTRIES; b++) {
            if (!((moving_mask >> b) & 1)) continue;
            for (uint64_t o = 0; o < offsets(); o++) {
                expected++;
                auto it = lines.find(region_line(b, o));
                if (it == lines.end() || it->second.copy_reads != 1 || it->second.copy_writes != 1) {
                    fail("moving line not copied exactly once", region_line(b, o));
                    return;
                }
            }
        }
        for (auto& kv : lines) {
            int b = int(kv.first & 63) ^ fold_offset(kv.first >> 6);
            if (!((moving_mask >> b) & 1) && (kv.second.copy_reads || kv.second.copy_writes)) fail("non-moving line copied", kv.first);
        }
        if (swaps != 1) fail("swap count is not one", uint64_t(swaps));
        if (done_events != 1) fail("done event count is not one", uint64_t(done_events));
        if (evt_line_count != expected) fail("line event count differs from moving lines", uint64_t(evt_line_count));
        if (line_events != expected) fail("copy write count differs from moving lines", uint64_t(line_events));
        if (top->mig_busy) fail("engine still busy after done");
        for (int i = 0; i < ENTRIES; i++) {
            if (cur[region][i] != stage[i]) fail("current table differs from staging after swap", i);
        }

        // the walk fields keep the last bucket and its line count
        if (moving_mask != 0) {
            int last = 0;
            for (int b = 0; b < ENTRIES; b++) {
                if ((moving_mask >> b) & 1) last = b;
            }
            if (int(top->mig_bucket) != last) fail("MIG_STATUS bucket after the migration", top->mig_bucket);
            if (top->mig_ptr != (offsets() & ((uint64_t(1) << BOFF_W) - 1))) fail("MIG_PTR after the migration", top->mig_ptr);
        } else if (top->mig_ptr != 0) {
            fail("MIG_PTR after a migration that moved nothing", top->mig_ptr);
        }
    }
};

// TESTS
typedef bool (*TestFn)(Bench&);

static void setup(Bench& tb, int size_log2, int rate, int burst) {
    tb.size_log2 = size_log2;
    tb.base = uint64_t(3) << size_log2;
    tb.rate = rate;
    tb.burst = burst;
    tb.clear_models();
    tb.region_enable = true;
    tb.default_tables();
    tb.drive_config();
    tb.reset_dut(3);
    tb.cycle = 0;
}

static std::vector<int> some_buckets(Bench& tb, int count) {
    std::vector<int> all;
    for (int i = 0; i < ENTRIES; i++) all.push_back(i);
    std::shuffle(all.begin(), all.end(), tb.rng);
    all.resize(count);
    return all;
}

static bool full_migration(Bench& tb, int buckets, int rate, int burst, int size_log2 = 10) {
    setup(tb, size_log2, rate, burst);
    tb.move_buckets(some_buckets(tb, buckets));
    tb.fill_memory();
    for (int i = 0; i < 20; i++) tb.step();
    tb.start_migration();
    tb.run_to_end(400000);
    if (tb.refused_events) tb.fail("valid staging table refused", uint64_t(tb.last_err));
    tb.drain_host();
    tb.check_migration_done();
    tb.check_final_contents();
    if (tb.host_reads_checked == 0 || tb.host_writes_done == 0) tb.fail("host traffic did not run");
    return tb.errors == 0;
}

static bool test_eight_buckets(Bench& tb) { return full_migration(tb, 8, 25, 4); }

static bool test_fast_rate(Bench& tb) {
    tb.map_ready_pct = 50;
    tb.adm_delay_max = 12;
    tb.ret_delay_max = 30;
    return full_migration(tb, 12, 1023, 15);
}

static bool test_slow_fences(Bench& tb) {
    tb.phantom_pct = 20;
    return full_migration(tb, 9, 512, 8, 11);
}

// A fast pipeline leaves the token bucket as the only limit on line starts.
// A burst of 0 still lets one token build up, so the migration finishes.
static bool test_burst_zero(Bench& tb) { return full_migration(tb, 2, 100, 0); }

static bool test_rate_bound(Bench& tb) {
    const int rate = 12;
    const int burst = 6;
    tb.map_ready_pct = 100;
    tb.adm_pct = 100;
    tb.adm_delay_max = 1;
    tb.ret_delay_max = 3;
    setup(tb, 10, rate, burst);
    tb.host_on = false;
    tb.move_buckets(some_buckets(tb, 4));
    tb.fill_memory();
    for (int i = 0; i < 300; i++) tb.step();
    tb.start_migration();
    uint64_t begin = tb.cycle;
    uint64_t first = 0;
    while (tb.cycle < begin + 100000 && !tb.done_events) {
        uint64_t before = tb.starts;
        tb.step();
        if (tb.starts != before) {
            if (first == 0) first = tb.cycle;
            double allowed = burst + double(tb.cycle - first) * rate / 256.0 + 1;
            if (double(tb.starts) > allowed) tb.fail("more lines than the rate allows", tb.starts);
        }
    }
    for (int i = 0; i < 4; i++) tb.step();
    double spent = double(tb.cycle - first);
    double lines = double(tb.starts);
    if (lines < 0.9 * (burst + spent * rate / 256.0) - 2) tb.fail("rate far below the cap", uint64_t(lines));
    tb.check_migration_done();
    tb.check_final_contents();
    tb.host_on = true;
    return tb.errors == 0;
}

// A lower burst clips the tokens held, so a start after it finds at most the new cap. The token
// model flags a line started without a token.
static bool test_burst_lowered(Bench& tb) {
    tb.map_ready_pct = 100;
    tb.adm_pct = 100;
    tb.adm_delay_max = 1;
    tb.ret_delay_max = 3;
    setup(tb, 10, 200, 15);
    tb.host_on = false;
    tb.move_buckets(some_buckets(tb, 2));
    tb.fill_memory();
    for (int i = 0; i < 100; i++) tb.step();
    tb.rate = 1;
    tb.burst = 1;
    tb.config_dirty = true;
    for (int i = 0; i < 4; i++) tb.step();
    tb.start_migration();
    const uint64_t begin = tb.cycle;
    while (tb.cycle < begin + 400 && !tb.done_events) tb.step();
    if (tb.starts > 2) tb.fail("more starts than a burst of 1 and a rate of 1/256 allow", tb.starts);
    if (tb.starts == 0) tb.fail("no start with a token held");
    tb.rate = 600;
    tb.burst = 4;
    tb.config_dirty = true;
    tb.run_to_end(400000);
    tb.check_migration_done();
    tb.check_final_contents();
    tb.host_on = true;
    return tb.errors == 0;
}

// A rate of 0 lets the tokens held run out and then stops the copy with busy set.
static bool test_rate_zero(Bench& tb) {
    tb.map_ready_pct = 100;
    tb.adm_pct = 100;
    tb.adm_delay_max = 1;
    tb.ret_delay_max = 3;
    setup(tb, 10, 200, 3);
    tb.host_on = false;
    tb.move_buckets(some_buckets(tb, 2));
    tb.fill_memory();
    for (int i = 0; i < 100; i++) tb.step();
    tb.rate = 0;
    tb.config_dirty = true;
    tb.start_migration();
    const uint64_t begin = tb.cycle;
    while (tb.cycle < begin + 3000) tb.step();
    if (tb.starts != 3) tb.fail("starts with a rate of 0 and three tokens held", tb.starts);
    if (!tb.top->mig_busy || tb.done_events) tb.fail("migration ended with a rate of 0");
    tb.rate = 300;
    tb.config_dirty = true;
    tb.run_to_end(400000);
    tb.check_migration_done();
    tb.check_final_contents();
    tb.host_on = true;
    return tb.errors == 0;
}

static void expect_refusal(Bench& tb, int code) {
    const uint64_t bucket = tb.top->mig_bucket;
    const uint64_t ptr = tb.top->mig_ptr;
    tb.start_migration();
    tb.step_through_check(true, code);
    tb.run_to_end(2000);
    if (tb.top->mig_bucket != bucket || tb.top->mig_ptr != ptr) tb.fail("refused start changed MIG_STATUS bucket or MIG_PTR");
    if (tb.refused_events != 1) tb.fail("start not refused");
    if (tb.last_err != code) tb.fail("wrong refusal code", uint64_t(tb.last_err));
    if (int(tb.top->mig_err_code) != code) tb.fail("error code not held", tb.top->mig_err_code);
    if (!tb.lines.empty()) tb.fail("refused start copied lines");
    if (tb.swaps || tb.done_events) tb.fail("refused start swapped");
    if (tb.top->mig_busy) tb.fail("busy after refusal");
}

static bool refuse_case(Bench& tb, int expected) {
    setup(tb, 10, 100, 4);
    tb.move_buckets(some_buckets(tb, 6));
    if (expected == 1) {
        tb.stage[5] = Entry{NUM_STACKS - 1, 100};
        tb.stage[9] = Entry{NUM_STACKS - 1, 100};
    }
    if (expected == 2) {
        // a swap of two buckets: each target is still in use by the other
        tb.stage[12] = tb.cur[tb.region][20];
        tb.stage[20] = tb.cur[tb.region][12];
    }
    if (expected == 3) {
        tb.stage[9] = tb.cur[tb.region][5];
        tb.stage[5] = tb.cur[tb.region][5];
    }
    tb.fill_memory();
    expect_refusal(tb, (expected == 3) ? 1 : expected);
    return tb.errors == 0;
}

static bool test_refuse_shared_slot(Bench& tb) { return refuse_case(tb, 1); }
static bool test_refuse_target_in_use(Bench& tb) { return refuse_case(tb, 2); }
static bool test_refuse_both(Bench& tb) { return refuse_case(tb, 3); }

// ONE STACK
// The region lives wholly on stack 0 with a budget of 128. Buckets 2 and 40
// already sit on slots 66 and 127, so slots 2 and 40 are free and every other
// slot below 64 is in use.
static void one_stack_tables(Bench& tb) {
    for (int r = 0; r < NUM_REGIONS; r++) {
        for (int i = 0; i < ENTRIES; i++) tb.cur[r][i] = Entry{0, i};
    }
    tb.cur[tb.region][2] = Entry{0, 66};
    tb.cur[tb.region][40] = Entry{0, 127};
    for (int i = 0; i < ENTRIES; i++) tb.stage[i] = tb.cur[tb.region][i];
    tb.config_dirty = true;
}

// Targets 2 and 64 equal slots 66 and 0 in their low six bits, and both of
// those are in use, so a check that dropped slot bit 6 would refuse the start.
static bool test_one_stack_high_slots(Bench& tb) {
    setup(tb, 10, 300, 6);
    one_stack_tables(tb);
    tb.stage[10] = Entry{0, 2};
    tb.stage[20] = Entry{0, 64};
    tb.stage[30] = Entry{0, 126};
    tb.stage[50] = Entry{0, 40};
    tb.stage[2] = Entry{0, 65};
    tb.stage[40] = Entry{0, 100};
    for (int b : {5, 17, 33, 61}) tb.stage[b] = Entry{0, tb.free_slot(0)};
    tb.fill_memory();
    for (int i = 0; i < 20; i++) tb.step();
    tb.start_migration();
    tb.run_to_end(400000);
    if (tb.refused_events) tb.fail("valid staging table refused", uint64_t(tb.last_err));
    tb.drain_host();
    tb.check_migration_done();
    tb.check_final_contents();
    if (tb.host_reads_checked == 0 || tb.host_writes_done == 0) tb.fail("host traffic did not run");
    return tb.errors == 0;
}

// Refusals on slots above 63, then an accepted start from the same tables.
static bool test_one_stack_refusals(Bench& tb) {
    setup(tb, 10, 300, 6);
    one_stack_tables(tb);
    tb.fill_memory();
    tb.stage[40] = Entry{0, 80};
    tb.stage[7] = Entry{0, 127};
    expect_refusal(tb, 2);

    tb.stage[40] = tb.cur[tb.region][40];
    tb.stage[7] = Entry{0, 90};
    tb.stage[8] = Entry{0, 90};
    expect_refusal(tb, 1);

    tb.stage[8] = Entry{0, 91};
    tb.start_migration();
    tb.step_through_check(false, 0);
    tb.run_to_end(400000);
    if (tb.refused_events) tb.fail("valid staging table refused", uint64_t(tb.last_err));
    tb.drain_host();
    tb.check_migration_done();
    tb.check_final_contents();
    return tb.errors == 0;
}

static bool test_nothing_moves(Bench& tb) {
    setup(tb, 10, 25, 4);
    tb.fill_memory();
    tb.start_migration();
    tb.step_through_check(false, 0);
    tb.step_to_empty_swap();
    tb.run_to_end(2000);
    tb.check_migration_done();
    return tb.errors == 0;
}

static bool test_region_disabled(Bench& tb) {
    setup(tb, 10, 25, 4);
    tb.move_buckets(some_buckets(tb, 3));
    tb.region_enable = false;
    tb.host_on = false;
    tb.fill_memory();
    tb.start_migration();
    tb.step_through_check(false, 0);
    tb.step_to_empty_swap();
    tb.run_to_end(2000);
    tb.check_migration_done();
    tb.host_on = true;
    return tb.errors == 0;
}

static bool test_reset_mid_migration(Bench& tb) {
    setup(tb, 10, 400, 4);
    tb.move_buckets(some_buckets(tb, 8));
    tb.fill_memory();
    tb.start_migration();
    uint64_t when = uint64_t(tb.rand_int(1, 100));
    for (int i = 0; i < 100000 && tb.starts < when; i++) tb.step();
    for (int i = tb.rand_int(0, 6); i > 0; i--) tb.step();
    MigState before = tb.read_state();
    if (!before.active) tb.fail("engine not active before the reset");
    tb.top->rst_n = 0;
    tb.top->eval();
    MigState during = tb.read_state();
    if (during.hold_valid || during.active || tb.top->map_valid || tb.top->mig_busy) tb.fail("reset left engine state");
    tb.tick();
    tb.tick();
    tb.top->rst_n = 1;
    tb.top->eval();
    MigState after = tb.read_state();
    if (after.hold_valid || after.active || tb.top->map_valid || tb.top->mig_busy || tb.top->mig_swap) {
        tb.fail("engine not in reset state after reset");
    }

    // Tables return to reset and memory is undefined, so software programs both again.
    tb.clear_models();
    tb.default_tables();
    tb.move_buckets(some_buckets(tb, 5));
    tb.fill_memory();
    for (int i = 0; i < 50; i++) {
        MigState s = tb.step();
        if (s.hold_valid || s.active) tb.fail("hold or activity after reset without a start");
    }
    tb.start_migration();
    tb.run_to_end(400000);
    tb.drain_host();
    tb.check_migration_done();
    tb.check_final_contents();
    return tb.errors == 0;
}

static bool test_reset_mid_check(Bench& tb) {
    setup(tb, 10, 100, 4);
    tb.fill_memory();
    tb.start_migration();
    for (int i = tb.rand_int(2, 60); i > 0; i--) tb.step();
    if (!tb.top->mig_busy) tb.fail("engine not busy in its start check");
    tb.top->rst_n = 0;
    tb.top->eval();
    tb.tick();
    tb.top->rst_n = 1;
    tb.top->eval();
    MigState after = tb.read_state();
    if (after.hold_valid || after.active || tb.top->mig_busy || tb.top->map_valid) tb.fail("engine not in reset state after reset");
    tb.clear_models();
    tb.default_tables();
    tb.fill_memory();
    tb.start_migration();
    tb.run_to_end(2000);
    tb.check_migration_done();
    return tb.errors == 0;
}

static bool test_back_to_back(Bench& tb) {
    if (!full_migration(tb, 5, 300, 6)) return false;

    // a second migration moves some buckets again from the swapped table
    tb.lines.clear();
    std::vector<int> again = some_buckets(tb, 4);
    for (int b : again) tb.stage[b] = Entry{tb.cur[tb.region][b].stack, tb.free_slot(tb.cur[tb.region][b].stack)};

    // a refused start in between keeps the walk fields of the first migration
    const Entry kept = tb.stage[again[1]];
    tb.stage[again[1]] = tb.stage[again[0]];
    tb.lines.clear();
    expect_refusal(tb, 1);
    tb.stage[again[1]] = kept;
    tb.lines.clear();
    tb.start_migration();
    tb.step_through_check(false, 0);
    tb.run_to_end(400000);
    tb.drain_host();
    tb.check_migration_done();
    tb.check_final_contents();
    return tb.errors == 0;
}

int main(int argc, char** argv) {
    uint64_t seed = 1;
    for (int i = 1; i < argc; i++) {
        if (std::strncmp(argv[i], "--seed=", 7) == 0) seed = std::strtoull(argv[i] + 7, nullptr, 0);
    }

    struct Case {
        const char* name;
        TestFn fn;
    } cases[] = {
        {"eight_buckets", test_eight_buckets},
        {"fast_rate_reorder", test_fast_rate},
        {"slow_fences", test_slow_fences},
        {"rate_bound", test_rate_bound},
        {"burst_lowered", test_burst_lowered},
        {"rate_zero", test_rate_zero},
        {"burst_zero", test_burst_zero},
        {"refuse_shared_slot", test_refuse_shared_slot},
        {"refuse_target_in_use", test_refuse_target_in_use},
        {"refuse_both", test_refuse_both},
        {"nothing_moves", test_nothing_moves},
        {"region_disabled", test_region_disabled},
        {"reset_mid_check", test_reset_mid_check},
        {"reset_mid_migration", test_reset_mid_migration},
        {"back_to_back", test_back_to_back},
        {"one_stack_high_slots", test_one_stack_high_slots},
        {"one_stack_refusals", test_one_stack_refusals},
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
