// ============================================================================
// tb_env.cpp : top-level test environment around rbt_top
// ============================================================================
#include "tb_env.h"

#include <cstdarg>
#include <cstdio>
#include <string>

#include "Vrbt_top.h"
#include "rbt_regs.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

#ifndef TB_FRER_EN
#define TB_FRER_EN 1
#endif
#ifndef TB_PREEMPT_EN
#define TB_PREEMPT_EN 1
#endif

namespace tb {

std::string format(const char* pattern, ...) {
  char    text[1024];
  va_list args;
  va_start(args, pattern);
  std::vsnprintf(text, sizeof text, pattern, args);
  va_end(args);
  return text;
}

// Limits of the specification used by the environment
constexpr uint64_t INIT_LIMIT    = 2048;
constexpr uint64_t ACCESS_LIMIT  = 200000;
constexpr uint64_t IDLE_SETTLE   = 4000;

// ----------------------------------------------------------------------------
// Construction
// ----------------------------------------------------------------------------
Env::Env(const Options& opts, int argc, char** argv)
    : options(opts), frer_en(TB_FRER_EN != 0), preempt_en(TB_PREEMPT_EN != 0), model(frer_en, preempt_en) {
  context = new VerilatedContext;
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  top = new Vrbt_top{context};
  rng.seed(options.seed);

  for (int p = 0; p < NUM_PORTS; p++) {
    rx[p].setup(p, options.seed);
    tx[p].setup(p, preempt_en, options.seed);
    if (options.pcap) {
      pcap_rx_[p].reset(new PcapWriter);
      pcap_tx_[p].reset(new PcapWriter);
      pcap_rx_[p]->open(capture_path(p, false));
      pcap_tx_[p]->open(capture_path(p, true));
    }
  }

  top->i_clk   = 0;
  top->i_rst_n = 0;
  top->eval();
}

Env::~Env() {
  top->final();
#if VM_COVERAGE
  context->coveragep()->write((options.out_dir + "/coverage.dat").c_str());
#endif
  delete top;
  delete context;
}

// ----------------------------------------------------------------------------
// One clock cycle
// ----------------------------------------------------------------------------
void Env::tick() {
  if (on_cycle_hook) on_cycle_hook();
  uint64_t now = cycle * UNITS_PER_CYCLE;

  // drive
  top->i_rst_n   = in_reset ? 0 : 1;
  top->i_time_ns = time.ns();
  model.now_cycle = cycle;
  model.now_ns    = time.ns();

  Beat rx_beat[NUM_PORTS];
  top->i_rx_tvalid = 0;
  top->i_rx_tlast  = 0;
  top->i_rx_tuser  = 0;
  top->i_rx_tkeep  = 0;
  for (int p = 0; p < NUM_PORTS; p++) {
    if (!in_reset) rx_beat[p] = rx[p].drive(now);
    top->i_rx_tdata[2 * p]     = static_cast<uint32_t>(rx_beat[p].data);
    top->i_rx_tdata[2 * p + 1] = static_cast<uint32_t>(rx_beat[p].data >> 32);
    top->i_rx_tvalid |= static_cast<uint8_t>(rx_beat[p].valid << p);
    top->i_rx_tlast |= static_cast<uint8_t>(rx_beat[p].last << p);
    top->i_rx_tuser |= static_cast<uint8_t>(rx_beat[p].user << p);
    top->i_rx_tkeep |= uint64_t(rx_beat[p].keep) << (8 * p);
  }

  bool ready_express[NUM_PORTS] = {};
  bool ready_preempt[NUM_PORTS] = {};
  top->i_txe_tready = 0;
  top->i_txp_tready = 0;
  for (int p = 0; p < NUM_PORTS; p++) {
    if (!in_reset) tx[p].drive(now, (top->o_mm_hold >> p) & 1, ready_express[p], ready_preempt[p]);
    top->i_txe_tready |= static_cast<uint8_t>(ready_express[p] << p);
    top->i_txp_tready |= static_cast<uint8_t>(ready_preempt[p] << p);
  }

  top->i_axil_awvalid = axil.write_busy && !axil.aw_done && !in_reset;
  top->i_axil_awaddr  = axil.write_addr;
  top->i_axil_wvalid  = axil.write_busy && !axil.w_done && !in_reset;
  top->i_axil_wdata   = axil.write_data;
  top->i_axil_wstrb   = axil.write_strb;
  top->i_axil_bready  = !in_reset;
  top->i_axil_arvalid = axil.read_busy && !axil.ar_done && !in_reset;
  top->i_axil_araddr  = axil.read_addr;
  top->i_axil_rready  = !in_reset;

  // settle and sample
  top->i_clk = 0;
  context->timeInc(1);
  top->eval();

  if (in_reset || initializing) check_reset_outputs();

  // Until a test enables a gate control list, every gate stays open. The
  // write may take effect before its response.
  if (axil.write_busy) {
    uint32_t local = axil.write_addr - RBT_SCHED_BASE;
    if (local < 0x8000 && (local & 0xFFFu) == 0 && (axil.write_data & (RBT_SCH_GATE_ENABLE | RBT_SCH_CONFIG_CHANGE)))
      gate_lists_used = true;
  }
  if (!in_reset && !initializing && !gate_lists_used) {
    if (top->o_gate_state != ~0ull)
      throw Failure(format("o_gate_state 0x%016llx with every GATE_ENABLE clear",
                           (unsigned long long)top->o_gate_state));
    if (top->o_mm_hold) throw Failure(format("o_mm_hold 0x%02x without a gate control list", top->o_mm_hold));
  }

  // gate schedule against the model, once a port list went through it
  if (!in_reset && !initializing) {
    uint32_t local      = axil.write_addr - RBT_SCHED_BASE;
    int      write_port = axil.write_busy && local < 0x8000 && (local & 0xFFFu) == 0 ? int(local >> 12) : -1;
    uint64_t steps = model.sched.steps();
    gate_checker.sample(cycle, time.ns(), top->o_gate_state, top->o_mm_hold, write_port);
    if (model.sched.steps() != steps) model.step_cycles.push_back(cycle);
  }

  bool rx_fire[NUM_PORTS];
  for (int p = 0; p < NUM_PORTS; p++) {
    bool ready = (top->o_rx_tready >> p) & 1;
    rx_fire[p] = rx_beat[p].valid && ready;
    if (rx_beat[p].valid && !ready && !initializing) {
      rx_stall_cycles[p]++;
      if (forbid_rx_stall)
        throw Failure(format("port %d: o_rx_tready low at line rate (only a full write FIFO may stall, "
                             "Receive)", p));
    }
  }

  std::vector<TxCollected> collected;
  if (!in_reset) {
    for (int p = 0; p < NUM_PORTS; p++) {
      Beat express;
      express.valid = (top->o_txe_tvalid >> p) & 1;
      express.data  = (uint64_t(top->o_txe_tdata[2 * p + 1]) << 32) | top->o_txe_tdata[2 * p];
      express.keep  = static_cast<uint8_t>(top->o_txe_tkeep >> (8 * p));
      express.last  = (top->o_txe_tlast >> p) & 1;
      express.user  = (top->o_txe_tuser >> p) & 1;
      tx[p].sample(0, express, ready_express[p], now, cycle, collected);

      Beat preempt;
      preempt.valid = (top->o_txp_tvalid >> p) & 1;
      preempt.data  = (uint64_t(top->o_txp_tdata[2 * p + 1]) << 32) | top->o_txp_tdata[2 * p];
      preempt.keep  = static_cast<uint8_t>(top->o_txp_tkeep >> (8 * p));
      preempt.last  = (top->o_txp_tlast >> p) & 1;
      preempt.user  = (top->o_txp_tuser >> p) & 1;
      tx[p].sample(1, preempt, ready_preempt[p], now, cycle, collected);
      if (express.valid || preempt.valid) last_tx_cycle = cycle;
    }
  }

  bool aw_fire = top->i_axil_awvalid && top->o_axil_awready;
  bool w_fire  = top->i_axil_wvalid && top->o_axil_wready;
  bool b_fire  = top->o_axil_bvalid && top->i_axil_bready;
  bool ar_fire = top->i_axil_arvalid && top->o_axil_arready;
  bool r_fire  = top->o_axil_rvalid && top->i_axil_rready;
  uint32_t rdata = top->o_axil_rdata;
  int      rresp = top->o_axil_rresp;
  int      bresp = top->o_axil_bresp;

  // clock edge
  top->i_clk = 1;
  context->timeInc(1);
  top->eval();

  // advance the models
  for (int p = 0; p < NUM_PORTS; p++) {
    Frame done;
    if (rx[p].advance(rx_fire[p], now, cycle, done)) on_rx_frame(p, done);
  }
  for (const auto& item : collected) on_tx_frame(item);

  if (!in_reset) {
    if (b_fire && !(axil.write_busy && axil.aw_done && axil.w_done))
      throw Failure("AXI4-Lite: write response before both address and data were accepted");
    if (r_fire && !(axil.read_busy && axil.ar_done))
      throw Failure("AXI4-Lite: read data before the address was accepted");
    if (aw_fire) axil.aw_done = true;
    if (w_fire) axil.w_done = true;
    if (ar_fire) axil.ar_done = true;
    if (b_fire) {
      axil.write_resp = bresp;
      axil.write_done = true;
      axil.write_busy = false;
      axil.accesses++;
    }
    if (r_fire) {
      axil.read_data = rdata;
      axil.read_resp = rresp;
      axil.read_done = true;
      axil.read_busy = false;
      axil.accesses++;
    }
  }

  // Initialization ends with the first ready of any port, and every receive
  // port must be ready from then on.
  if (initializing) {
    init_cycles++;
    bool any_ready = top->o_rx_tready || top->o_axil_awready || top->o_axil_wready || top->o_axil_arready;
    if (any_ready) {
      initializing = false;
      if (top->o_rx_tready != 0xFF)
        throw Failure(format("initialization ended with o_rx_tready 0x%02x, every port must be ready",
                             top->o_rx_tready));
    } else if (init_cycles > INIT_LIMIT)
      throw Failure(format("initialization not done %llu cycles after reset (limit 2,048, Reset and "
                           "Initialization)",
                           (unsigned long long)init_cycles));
  }
  if (in_reset) reset_cycles_++;

  time.advance();
  cycle++;

  if (context->gotError()) throw Failure(format("assertion failed in the design at cycle %llu",
                                                (unsigned long long)cycle));
  if (context->gotFinish()) throw Failure("the design called $finish");
  if (options.max_cycles && cycle > options.max_cycles)
    throw Failure(format("watchdog: %llu cycles", (unsigned long long)options.max_cycles));
}

void Env::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles; i++) tick();
}

void Env::run_until(const std::function<bool()>& done, uint64_t limit, const char* what) {
  for (uint64_t i = 0; i < limit; i++) {
    if (done()) return;
    tick();
  }
  if (!done()) throw Failure(format("timeout after %llu cycles waiting for %s", (unsigned long long)limit, what));
}

// ----------------------------------------------------------------------------
// Reset
// ----------------------------------------------------------------------------
void Env::check_reset_outputs() {
  // The first cycle of reset still shows the state before it.
  if (in_reset && reset_cycles_ == 0) return;
  const char* phase = in_reset ? "in reset" : "while initializing";
  if (top->o_rx_tready) throw Failure(format("o_rx_tready 0x%02x %s", top->o_rx_tready, phase));
  if (top->o_axil_awready || top->o_axil_wready || top->o_axil_arready)
    throw Failure(format("AXI4-Lite ready high %s", phase));
  if (top->o_txe_tvalid || top->o_txp_tvalid) throw Failure(format("transmit tvalid high %s", phase));
  if (top->o_mm_hold) throw Failure(format("o_mm_hold high %s", phase));
  if (top->o_irq) throw Failure(format("o_irq high %s", phase));
  if (top->o_gate_state != ~0ull) throw Failure(format("o_gate_state not all open %s", phase));
}

void Env::set_reset(bool asserted) {
  if (asserted && !in_reset) {
    for (auto& mac : rx) mac.cut();
    for (auto& mac : tx) mac.cut();
    axil            = AxiLite{};
    reset_cycles_   = 0;
    gate_lists_used = false;
    scoreboard.void_pending();
    scoreboard.delivered_per_port = {};
    scoreboard.octets_per_port    = {};
    scoreboard.aborts_per_port    = {};
    model.reset();
    gate_checker.reset();
  }
  if (!asserted && in_reset) {
    initializing = true;
    init_cycles  = 0;
  }
  in_reset = asserted;
}

uint64_t Env::wait_init() {
  while (initializing) tick();
  return init_cycles;
}

void Env::reset(int cycles) {
  set_reset(true);
  run(static_cast<uint64_t>(cycles));
  set_reset(false);
  wait_init();
}

// A move takes the place of an advance of 3 ns, and the next one comes
// twelve cycles later, so that the time still advances by at most 15 ns over
// seven cycles when the move counts as 3 ns.
void Env::move_time(int64_t advance_ns) {
  run_until([&] { return time.next_advance() == 3; }, 16, "a 3 ns advance of the time");
  time.move(advance_ns);
}

// ----------------------------------------------------------------------------
// Registers
// ----------------------------------------------------------------------------
void Env::start_write(uint32_t address, uint32_t data, uint8_t strobes) {
  if (axil.write_busy) throw Failure("testbench: write started while another is open");
  axil.write_busy = true;
  axil.aw_done    = false;
  axil.w_done     = false;
  axil.write_done = false;
  axil.write_addr = address;
  axil.write_data = data;
  axil.write_strb = strobes;
}

void Env::start_read(uint32_t address) {
  if (axil.read_busy) throw Failure("testbench: read started while another is open");
  axil.read_busy = true;
  axil.ar_done   = false;
  axil.read_done = false;
  axil.read_addr = address;
}

int Env::finish_write() {
  uint32_t address = axil.write_addr;
  run_until([&] { return axil.write_done; }, ACCESS_LIMIT, format("write to 0x%05x", address).c_str());
  if (axil.write_resp == RESP_OKAY && axil.write_strb == 0xF) model.on_write(address, axil.write_data);
  return axil.write_resp;
}

uint32_t Env::finish_read(int* resp) {
  uint32_t address = axil.read_addr;
  run_until([&] { return axil.read_done; }, ACCESS_LIMIT, format("read of 0x%05x", address).c_str());
  if (resp) *resp = axil.read_resp;
  return axil.read_data;
}

int Env::write(uint32_t address, uint32_t data, uint8_t strobes) {
  start_write(address, data, strobes);
  return finish_write();
}

uint32_t Env::read(uint32_t address, int* resp) {
  start_read(address);
  return finish_read(resp);
}

void Env::write_ok(uint32_t address, uint32_t data) {
  int resp = write(address, data);
  if (resp != RESP_OKAY) throw Failure(format("write of 0x%08x to 0x%05x answered %d", data, address, resp));
}

uint32_t Env::read_ok(uint32_t address) {
  int      resp  = 0;
  uint32_t value = read(address, &resp);
  if (resp != RESP_OKAY) throw Failure(format("read of 0x%05x answered %d", address, resp));
  return value;
}

uint64_t Env::read64(uint32_t low_address) {
  uint32_t low  = read_ok(low_address);
  uint32_t high = read_ok(low_address + 4);
  return (uint64_t(high) << 32) | low;
}

// ----------------------------------------------------------------------------
// Traffic
// ----------------------------------------------------------------------------
uint32_t Env::send(int port, Frame frame) {
  frame.id = next_id_++;
  stamp_id(frame.bytes, frame.id);
  if (options.trace) {
    Header header = parse_header(frame.bytes);
    std::printf("queue port %d id %u %zu bytes%s%s\n", port, frame.id, frame.bytes.size(),
                header.tagged ? format(" vid %u pcp %u", header.vid, header.pcp).c_str() : "",
                header.rtag ? format(" seq %u", header.seq).c_str() : "");
  }
  rx[port].send(frame);
  frames_sent++;
  return frame.id;
}

uint32_t Env::send(int port, const FrameSpec& spec) {
  Frame frame;
  frame.bytes = build_frame(spec);
  return send(port, frame);
}

void Env::on_rx_frame(int port, const Frame& frame) {
  if (pcap_rx_[port]) pcap_rx_[port]->write(time.ns(), frame.bytes);
  if (on_rx_hook) on_rx_hook(port, frame);
  Prediction prediction = model.predict(port, frame);
  bool       bad        = prediction.error != RxError::none;
  if (options.trace)
    std::printf("rx port %d id %u %zu bytes error %s mask 0x%02x cycles %llu-%llu\n", port, frame.id,
                frame.bytes.size(), rx_error_name(prediction.error), prediction.mask,
                (unsigned long long)frame.first_cycle, (unsigned long long)frame.last_cycle);
  for (const Copy& copy : prediction.copies) {
    Expected expected;
    expected.id        = frame.id;
    expected.ingress   = port;
    expected.egress    = copy.port;
    expected.cls       = copy.cls;
    expected.handle    = prediction.handle;
    expected.express   = copy.express;
    expected.bad       = bad || prediction.end_drop;
    expected.droppable = (droppable_classes >> copy.cls) & 1;
    expected.abortable = prediction.cut_through && (expected.bad || prediction.stored > MAX_STORED || copy.oversize);
    expected.discard   = copy.oversize;
    expected.rx_first  = frame.first_cycle;
    expected.rx_last   = frame.last_cycle;
    expected.bytes     = copy.bytes;
    expected.alternate = copy.alternate;
    scoreboard.expect(expected);
  }
}

void Env::on_tx_frame(const TxCollected& collected) {
  if (pcap_tx_[collected.port]) pcap_tx_[collected.port]->write(time.ns(), collected.frame.bytes);
  if (options.trace) {
    uint32_t id = 0;
    bool     known = find_id(collected.frame.bytes, id);
    std::printf("tx port %d %s id %s %zu bytes%s cycles %llu-%llu\n", collected.port,
                collected.express ? "express" : "preemptable", known ? std::to_string(id).c_str() : "none",
                collected.frame.bytes.size(), collected.frame.fcs_error ? " tuser" : "",
                (unsigned long long)collected.frame.first_cycle, (unsigned long long)collected.frame.last_cycle);
  }
  scoreboard.observe(collected.port, collected.express, collected.frame);
  uint32_t sent_id = 0;
  if (model.buffer_tracked && !collected.frame.fcs_error && find_id(collected.frame.bytes, sent_id))
    model.on_transmit(sent_id, collected.port);
  if (on_tx_hook) on_tx_hook(collected);
}

bool Env::traffic_idle() const {
  for (const auto& mac : rx)
    if (!mac.idle()) return false;
  return true;
}

void Env::drain(uint64_t limit) {
  uint64_t start = cycle;
  while (cycle - start < limit) {
    bool quiet = traffic_idle() && cycle - last_tx_cycle > IDLE_SETTLE;
    for (const auto& mac : tx) quiet = quiet && mac.idle();
    if (quiet) break;
    tick();
  }
  if (!traffic_idle()) {
    size_t waiting = 0;
    for (const auto& mac : rx) waiting += mac.queued();
    throw Failure(format("%zu frames still waiting to enter after %llu cycles (receive stalled)", waiting,
                         (unsigned long long)limit));
  }
}

// ----------------------------------------------------------------------------
// End-of-test checks
// ----------------------------------------------------------------------------
void Env::finish() {
  drain(400000);
  scoreboard.finish();

  uint32_t free_cells = read_ok(RBT_BUF_FREE_CELLS) & 0xFFFu;
  uint32_t free_nodes = read_ok(RBT_BUF_FREE_NODES) & 0x1FFFu;
  figure("free_cells", free_cells, "cells");
  figure("free_nodes", free_nodes, "nodes");
  if (free_cells != 2048) throw Failure(format("FREE_CELLS reads %u at the end, expected 2048", free_cells));
  if (free_nodes != 4096) throw Failure(format("FREE_NODES reads %u at the end, expected 4096", free_nodes));
  for (int c = 0; c < NUM_CLASSES; c++) {
    uint32_t cells = read_ok(RBT_BUF_CELLS_USED(c));
    uint32_t nodes = read_ok(RBT_BUF_NODES_USED(c));
    if (cells || nodes) throw Failure(format("class %d holds %u cells and %u nodes at the end", c, cells, nodes));
  }
  for (int q = 0; q < NUM_PORTS * NUM_CLASSES; q++) {
    uint32_t depth = read_ok(RBT_BUF_QUEUE_DEPTH(q));
    if (depth) throw Failure(format("queue %d (port %d class %d) holds %u frames at the end", q, q / 8, q % 8, depth));
  }

  for (int p = 0; p < NUM_PORTS; p++) {
    const PortCounters& want = model.counters[p];
    uint64_t frames = read64(RBT_IN_RX_FRAMES_LO(p));
    uint64_t octets = read64(RBT_IN_RX_OCTETS_LO(p));
    uint32_t fcs    = read_ok(RBT_IN_RX_ERR_FCS(p));
    uint32_t runt   = read_ok(RBT_IN_RX_ERR_RUNT(p));
    uint32_t over   = read_ok(RBT_IN_RX_ERR_OVER(p));
    uint32_t keep   = read_ok(RBT_IN_RX_ERR_KEEP(p));
    if (frames != want.rx_frames || octets != want.rx_octets || fcs != want.rx_fcs || runt != want.rx_runt ||
        over != want.rx_oversize || keep != want.rx_keep)
      throw Failure(format("port %d receive counters frames %llu octets %llu fcs %u runt %u over %u keep %u, "
                           "expected %llu %llu %u %u %u %u",
                           p, (unsigned long long)frames, (unsigned long long)octets, fcs, runt, over, keep,
                           (unsigned long long)want.rx_frames, (unsigned long long)want.rx_octets, want.rx_fcs,
                           want.rx_runt, want.rx_oversize, want.rx_keep));

    uint64_t tx_frames = read64(RBT_ED_TX_FRAMES_LO(p));
    uint64_t tx_octets = read64(RBT_ED_TX_OCTETS_LO(p));
    uint32_t tx_aborts = read_ok(RBT_ED_TX_ABORTS(p));
    if (tx_frames != scoreboard.delivered_per_port[p] || tx_octets != scoreboard.octets_per_port[p] ||
        tx_aborts != scoreboard.aborts_per_port[p])
      throw Failure(format("port %d transmit counters frames %llu octets %llu aborts %u, seen on the wire %llu "
                           "%llu %llu",
                           p, (unsigned long long)tx_frames, (unsigned long long)tx_octets, tx_aborts,
                           (unsigned long long)scoreboard.delivered_per_port[p],
                           (unsigned long long)scoreboard.octets_per_port[p],
                           (unsigned long long)scoreboard.aborts_per_port[p]));
  }

  uint64_t stalls = 0;
  for (uint64_t value : rx_stall_cycles) stalls += value;
  figure("rx_stall_cycles", static_cast<double>(stalls), "cycles");
  uint64_t preemptions = 0;
  for (const auto& mac : tx) preemptions += mac.preemptions;
  figure("preemptions", static_cast<double>(preemptions), "frames");
  figure("frames_sent", static_cast<double>(frames_sent), "frames");
  figure("frames_delivered", static_cast<double>(scoreboard.delivered), "copies");
  figure("frames_dropped", static_cast<double>(scoreboard.dropped), "copies");
  figure("frames_aborted", static_cast<double>(scoreboard.aborted), "copies");
  if (scoreboard.discarded) figure("frames_discarded", static_cast<double>(scoreboard.discarded), "copies");
  figure("cycles", static_cast<double>(cycle), "cycles");
}

bool Env::top_irq() const { return top->o_irq != 0; }

std::string Env::capture_path(int port, bool transmit) const {
  return format("%s/%s_%s%d.pcap", options.out_dir.c_str(), options.test.c_str(), transmit ? "tx" : "rx", port);
}

void Env::flush_captures() {
  for (int p = 0; p < NUM_PORTS; p++) {
    if (pcap_rx_[p]) pcap_rx_[p]->flush();
    if (pcap_tx_[p]) pcap_tx_[p]->flush();
  }
}

void Env::figure(const std::string& name, double value, const char* unit) {
  std::printf("figure: %-28s %12.2f %s\n", name.c_str(), value, unit);
}

}  // namespace tb
