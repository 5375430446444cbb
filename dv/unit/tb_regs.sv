module tb_regs
  import sr_pkg::*;
  import sr_unit_pkg::*;
#(
    parameter int unsigned NumDims = 3
);

  localparam sr_cfg_t Cfg = (NumDims == 4) ? SrCfg4d : SrCfg3d;
  localparam int unsigned NumNetPorts = 2 * NumDims;
  localparam int unsigned NumSubnets = 2 * (NumDims - 1);
  localparam int unsigned NumIrq = 4;
  localparam int unsigned Depth = Cfg.RecordDepth;

  // REGISTER MAP

  localparam logic [11:0] AddrId = 12'h000;
  localparam logic [11:0] AddrBuild = 12'h004;
  localparam logic [11:0] AddrStraps = 12'h008;
  localparam logic [11:0] AddrLink = 12'h00C;
  localparam logic [11:0] AddrEpoch = 12'h010;
  localparam logic [11:0] AddrLabel = 12'h014;
  localparam logic [11:0] AddrOverride = 12'h018;
  localparam logic [11:0] AddrRemoval = 12'h01C;
  localparam logic [11:0] AddrRecordCount = 12'h020;
  localparam logic [11:0] AddrRecordLost = 12'h024;
  localparam logic [11:0] AddrRecordLow = 12'h028;
  localparam logic [11:0] AddrRecordHigh = 12'h02C;
  localparam logic [11:0] AddrRecordPop = 12'h030;
  localparam logic [11:0] AddrIrqStatus = 12'h040;
  localparam logic [11:0] AddrIrqEnable = 12'h044;
  localparam logic [11:0] AddrFlitBase = 12'h100;
  localparam logic [11:0] AddrErrorsBase = 12'h200;

  localparam int unsigned IrqEpoch = 0;
  localparam int unsigned IrqRecord = 1;
  localparam int unsigned IrqOverflow = 2;
  localparam int unsigned IrqRemoved = 3;

  typedef enum int {
    RegNone,
    RegId,
    RegBuild,
    RegStraps,
    RegLink,
    RegEpoch,
    RegLabel,
    RegOverride,
    RegRemoval,
    RegRecordCount,
    RegRecordLost,
    RegRecordLow,
    RegRecordHigh,
    RegRecordPop,
    RegIrqStatus,
    RegIrqEnable,
    RegFlitIn,
    RegFlitOut,
    RegErrors
  } reg_e;

  // DUT SIGNALS

  logic                               clk_i = 1'b0;
  logic                               rst_ni = 1'b0;
  sr_apb_req_t                        apb_req;
  sr_apb_rsp_t                        apb_rsp;
  logic                               irq;
  sr_coords_t                         node;
  sr_coords_t                         extent;
  logic            [NumNetPorts-1:0]  link_up;
  logic            [NumNetPorts-1:0]  flit_in;
  logic            [NumNetPorts-1:0]  flit_out;
  sr_ctrl_cmd_t                       cmd;
  sr_ctrl_status_t                    status;

  always #5 clk_i = ~clk_i;

  sr_regs #(
      .Cfg      (Cfg),
      .apb_req_t(sr_apb_req_t),
      .apb_rsp_t(sr_apb_rsp_t)
  ) dut (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .apb_req_i (apb_req),
      .apb_rsp_o (apb_rsp),
      .irq_o     (irq),
      .node_i    (node),
      .extent_i  (extent),
      .link_up_i (link_up),
      .flit_in_i (flit_in),
      .flit_out_i(flit_out),
      .cmd_o     (cmd),
      .status_i  (status)
  );

  // APB TRANSFERS

  // Events forced in one cycle on top of the random ones
  typedef struct {
    bit                     epoch_run;
    int unsigned            offers;
    int                     offer_port;   // -1 for a random port
    bit                     done_rise;
    logic [NumNetPorts-1:0] flit_in;
    logic [NumNetPorts-1:0] flit_out;
  } forced_t;

  class Transfer;
    logic [11:0] addr;
    bit          write;
    logic [31:0] wdata;
    int unsigned gap;             // idle cycles before the setup phase
    int          fire_offset;     // forced events, cycles after the access phase
    bit          fire_valid;
    forced_t     fire;
    bit          done;
    bit          aborted;
    logic [31:0] rdata;
    bit          slverr;
    longint      access_cycle;
  endclass

  typedef enum int {
    MasterIdle,
    MasterSetup,
    MasterAccess
  } master_e;

  Transfer     apb_queue[$];
  Transfer     current;
  master_e     master_state;
  int unsigned gap_left;
  bit          hold_in_reset;       // start no transfer while rst_ni is low

  // SCENARIO KNOBS

  string       scenario;
  int unsigned seed;
  bit          background;          // random events and flit pulses
  int unsigned flit_pct;
  int unsigned offer_pct;
  int unsigned trigger_permille;
  int unsigned link_permille;
  bit          random_apb;
  int unsigned pending_offers;
  int          pending_port;
  forced_t     forced[longint];
  int unsigned reset_abort_pct;     // chance that the master drops its transfer at reset

  // REGISTER MODEL

  logic [NumNetPorts-1:0] m_override;
  logic                   m_removal;
  logic [NumIrq-1:0]      m_status;
  logic [NumIrq-1:0]      m_enable;
  logic [31:0]            m_flit_in [NumNetPorts];
  logic [31:0]            m_flit_out[NumNetPorts];
  logic [31:0]            m_errors  [NumNetPorts+1];
  logic [31:0]            m_lost;
  logic                   m_irq;
  logic                   m_done_seen;  // removal_done of the previous cycle

  logic [NumNetPorts-1:0] link_prev;

  // Command pulses follow the access phase by one cycle
  longint                 pulse_due[2];
  string                  pulse_name[2] = '{"override_write", "record_pop"};

  // CONTROLLER MODEL

  sr_epoch_phase_e            c_phase;
  sr_epoch_t                  c_active;
  sr_epoch_t                  c_target;
  sr_epoch_t                  c_route;
  logic [MaxSubnets-1:0][1:0] c_label;
  logic [MaxSubnets-1:0][1:0] c_shadow;
  int unsigned                c_timer;
  int unsigned                c_change_hold;
  logic                       c_change;
  logic                       c_done;
  bit                         c_armed;
  int unsigned                c_done_timer;
  logic                       c_removal_seen;
  sr_record_t                 c_queue[$];
  int                         c_serials[$];  // bench serial of each queued record
  sr_record_t                 c_stale;
  int unsigned                next_id;
  int                         next_serial;
  bit                         run_now;
  bit                         offer_now;
  bit                         pop_now;
  sr_record_t                 offer_record;

  // Record identity by bench serial, -1 when the queue is empty
  bit                         popped[int];
  int                         front_id;

  // COVERAGE OF THE MEETING CASES

  int unsigned cov_w1c_event[NumIrq];
  int unsigned cov_pop_push;
  int unsigned cov_pop_push_empty;
  int unsigned cov_pop_full_offer;
  int unsigned cov_override_same;
  int unsigned cov_override_change;
  int unsigned cov_count_read;
  int unsigned cov_errors_read;
  int unsigned cov_unmapped;
  int unsigned cov_ro_write;
  int unsigned cov_reset_setup;
  int unsigned cov_reset_access;
  int unsigned cov_reset_idle;
  int unsigned cov_reset_mid_access;
  int unsigned cov_reset_mid_setup;
  int unsigned cov_first_access;
  int unsigned cov_irq_high;
  int unsigned cov_record_read;
  int unsigned resets_done;
  longint      release_cycle;
  longint      release_counted;
  int unsigned reads_done;
  int unsigned writes_done;

  // ADDRESS DECODE

  function automatic reg_e decode(logic [11:0] addr, output int index);
    index = 0;
    if (addr[1:0] != 2'b00) return RegNone;
    case (addr)
      AddrId:          return RegId;
      AddrBuild:       return RegBuild;
      AddrStraps:      return RegStraps;
      AddrLink:        return RegLink;
      AddrEpoch:       return RegEpoch;
      AddrLabel:       return RegLabel;
      AddrOverride:    return RegOverride;
      AddrRemoval:     return RegRemoval;
      AddrRecordCount: return RegRecordCount;
      AddrRecordLost:  return RegRecordLost;
      AddrRecordLow:   return RegRecordLow;
      AddrRecordHigh:  return RegRecordHigh;
      AddrRecordPop:   return RegRecordPop;
      AddrIrqStatus:   return RegIrqStatus;
      AddrIrqEnable:   return RegIrqEnable;
      default:         ;
    endcase
    if (addr >= AddrFlitBase + 12'h8 && addr < AddrFlitBase + 12'(8 * (NumNetPorts + 1))) begin
      index = int'((addr - AddrFlitBase) >> 3);
      return addr[2] ? RegFlitOut : RegFlitIn;
    end
    if (addr >= AddrErrorsBase && addr <= AddrErrorsBase + 12'(4 * NumNetPorts)) begin
      index = int'((addr - AddrErrorsBase) >> 2);
      return RegErrors;
    end
    return RegNone;
  endfunction

  function automatic string reg_name(logic [11:0] addr);
    int index;
    reg_e kind;
    kind = decode(addr, index);
    case (kind)
      RegFlitIn:  return $sformatf("FLIT_IN[%0d]", index);
      RegFlitOut: return $sformatf("FLIT_OUT[%0d]", index);
      RegErrors:  return $sformatf("ERRORS[%0d]", index);
      RegNone:    return $sformatf("unmapped 0x%03h", addr);
      default:    return kind.name();
    endcase
  endfunction

  function automatic bit is_counter(reg_e kind);
    return kind inside {RegFlitIn, RegFlitOut, RegErrors, RegRecordLost};
  endfunction

  function automatic bit is_writable(reg_e kind);
    return kind inside {RegOverride, RegRemoval, RegRecordPop, RegIrqStatus, RegIrqEnable};
  endfunction

  // Bits the map defines, the others are expected to read zero
  function automatic logic [31:0] defined_bits(reg_e kind);
    case (kind)
      RegBuild:       return 32'h0000_0FFF;
      RegLink:        return 32'((1 << NumNetPorts) - 1);
      RegEpoch:       return 32'h0001_3FFF;
      RegLabel:       return 32'((1 << (2 * NumSubnets)) - 1);
      RegOverride:    return 32'((1 << NumNetPorts) - 1);
      RegRemoval:     return 32'h3;
      RegRecordCount: return 32'h0000_00FF;
      RegRecordHigh:  return 32'h9FFF_FFFF;
      RegRecordPop:   return 32'h0;
      RegIrqStatus:   return 32'hF;
      RegIrqEnable:   return 32'hF;
      RegNone:        return 32'h0;
      default:        return 32'hFFFF_FFFF;
    endcase
  endfunction

  // EXPECTED READ DATA

  function automatic logic [31:0] record_low(sr_ctrl_status_t s);
    if (!s.record_valid) return '0;
    return {s.record.src, s.record.dst};
  endfunction

  function automatic logic [31:0] record_high(sr_ctrl_status_t s);
    if (!s.record_valid) return '0;
    return {1'b1, 2'b00, s.record.kind, s.record.port, s.record.vc, s.record.epoch, s.record.tag};
  endfunction

  function automatic logic [31:0] expected_read(logic [11:0] addr);
    sr_ctrl_status_t        s;
    logic [NumNetPorts-1:0] l;
    int                     index;
    reg_e                   kind;
    s = status;
    l = link_up;
    kind = decode(addr, index);
    case (kind)
      RegId:          return 32'h5352_0001;
      RegBuild:       return {20'd0, 8'(Cfg.BufDepth), 4'(Cfg.NumDims)};
      RegStraps:      return {extent, node};
      RegLink:        return 32'(l);
      RegEpoch:
      return {15'd0, s.epoch_change, 2'd0, s.epoch.phase, s.epoch.route, s.epoch.target, s.epoch.active};
      RegLabel:       return 32'(s.label) & defined_bits(RegLabel);
      RegOverride:    return 32'(m_override);
      RegRemoval:     return {30'd0, s.removal_done, m_removal};
      RegRecordCount: return 32'(s.record_count);
      RegRecordLost:  return m_lost;
      RegRecordLow:   return record_low(s);
      RegRecordHigh:  return record_high(s);
      RegIrqStatus:   return 32'(m_status);
      RegIrqEnable:   return 32'(m_enable);
      RegFlitIn:      return m_flit_in[index-1];
      RegFlitOut:     return m_flit_out[index-1];
      RegErrors:      return m_errors[index];
      default:        return '0;
    endcase
  endfunction

  // MODEL RESET

  function automatic void model_reset();
    m_override = '0;
    m_removal = 1'b0;
    m_status = '0;
    m_enable = '0;
    for (int p = 0; p < int'(NumNetPorts); p++) begin
      m_flit_in[p] = '0;
      m_flit_out[p] = '0;
    end
    for (int p = 0; p <= int'(NumNetPorts); p++) m_errors[p] = '0;
    m_lost = '0;
    m_irq = 1'b0;
    m_done_seen = 1'b0;
    pulse_due = '{-1, -1};
    front_id = -1;
  endfunction

  function automatic void controller_reset();
    c_phase = EpochIdle;
    c_active = '0;
    c_target = '0;
    c_route = '0;
    c_label = '0;
    c_shadow = '0;
    c_timer = 0;
    c_change_hold = 0;
    c_change = 1'b0;
    c_done = 1'b0;
    c_armed = 0;
    c_done_timer = 0;
    c_removal_seen = 1'b0;
    c_queue.delete();
    c_serials.delete();
    c_stale = random_record(0);
    pending_offers = 0;
    forced.delete();
  endfunction

  // CONTROLLER DRIVE

  function automatic logic [MaxSubnets-1:0][1:0] random_labels();
    logic [MaxSubnets-1:0][1:0] labels;
    labels = 2 * MaxSubnets'($urandom);
    for (int s = 0; s < int'(NumSubnets); s++) labels[s] = 2'(urange(0, 2));
    return labels;
  endfunction

  function automatic sr_record_t random_record(int unsigned id);
    sr_record_t r;
    r.kind = sr_record_kind_e'(urange(0, 3));
    r.port = sr_port_t'(urange(0, NumNetPorts));
    r.vc = VcWidth'($urandom);
    r.epoch = c_active;
    r.tag = TagWidth'(id);
    r.src = sr_coords_t'($urandom);
    r.dst = sr_coords_t'(id);
    return r;
  endfunction

  function automatic sr_record_t new_record(int port);
    sr_record_t r;
    r = random_record(next_id);
    if (port >= 0) r.port = sr_port_t'(port);
    next_id = (next_id == 16'hFFFF) ? 1 : next_id + 1;
    return r;
  endfunction

  // Levels of this cycle, pulses follow once record_pop is known
  function automatic void drive_status_levels();
    status = '0;
    status.epoch.phase = c_phase;
    status.epoch.active = c_active;
    status.epoch.target = c_target;
    status.epoch.route = c_route;
    status.epoch_change = c_change;
    status.label = c_label;
    status.removal_done = c_done;
    status.record_valid = c_queue.size() > 0;
    status.record = (c_queue.size() > 0) ? c_queue[0] : c_stale;
    status.record_count = RecordCountWidth'(c_queue.size());
    status.event_port = sr_port_t'($urandom);
    status.event_kind = sr_record_kind_e'($urandom);
  endfunction

  function automatic void drive_status_pulses(forced_t f);
    bit room;
    pop_now = cmd.record_pop && c_queue.size() > 0;
    if (!rst_ni) begin
      pop_now = 0;
      return;
    end
    run_now = f.epoch_run || (c_phase == EpochDraining && c_timer == 0);
    offer_now = 0;
    if (f.offers > 0) begin
      pending_offers += f.offers;
      pending_port = f.offer_port;
    end
    if (run_now) begin
      offer_now = 1;
      offer_record = '0;
      offer_record.kind = RecordEpochChange;
      offer_record.epoch = (c_phase == EpochIdle) ? c_active + 1'b1 : c_target;
    end else if (pending_offers > 0) begin
      pending_offers--;
      offer_now = 1;
      offer_record = new_record(pending_port);
    end else if (background && chance(offer_pct)) begin
      offer_now = 1;
      offer_record = new_record(-1);
    end
    if (!offer_now) return;

    // A pop in the same cycle makes room first
    room = c_queue.size() < Depth || pop_now;
    if (cmd.record_pop && c_queue.size() == 0) cov_pop_push_empty++;
    if (cmd.record_pop && c_queue.size() > 0 && c_queue.size() < Depth) cov_pop_push++;
    if (cmd.record_pop && c_queue.size() == Depth) cov_pop_full_offer++;
    status.record_push = room;
    status.record_drop = !room;
    status.event_port = offer_record.port;
    status.event_kind = offer_record.kind;
    status.epoch_run = run_now;
  endfunction

  // Controller registers at the end of the cycle
  function automatic void controller_step(forced_t f);
    bit trigger;
    if (pop_now) begin
      c_stale = c_queue.pop_front();
      void'(c_serials.pop_front());
    end
    if (status.record_push) begin
      c_queue.push_back(offer_record);
      c_serials.push_back(next_serial++);
    end

    trigger = cmd.override_write || (cmd.removal != c_removal_seen) || (link_up != link_prev) ||
              (background && ($urandom % 1000) < trigger_permille);
    if (cmd.removal && !c_removal_seen) c_armed = 1;
    if (!cmd.removal) begin
      c_armed = 0;
      c_done = 1'b0;
      c_done_timer = 0;
    end
    c_removal_seen = cmd.removal;

    c_change = (c_phase != EpochIdle) || c_change_hold > 0;
    if (c_change_hold > 0) c_change_hold--;

    if (run_now) begin
      c_active = (c_phase == EpochIdle) ? c_active + 1'b1 : c_target;
      c_target = c_active;
      c_route = c_active;
      c_label = (c_phase == EpochIdle) ? random_labels() : c_shadow;
      c_phase = EpochIdle;
      c_change_hold = urange(2, 12);
      if (c_armed) c_done_timer = urange(2, 20);
    end else if (c_timer > 0) begin
      c_timer--;
    end else if (c_phase == EpochLabeling) begin
      c_phase = EpochDraining;
      c_route = c_target;
      c_timer = urange(1, 25);
    end

    if (trigger) begin
      c_target = (c_phase == EpochIdle) ? c_active + 1'b1 : c_target + 1'b1;
      c_route = c_active;
      c_phase = EpochLabeling;
      c_shadow = random_labels();
      c_timer = urange(3, 30);
    end

    if (c_done_timer > 0) begin
      c_done_timer--;
      if (c_done_timer == 0) c_done = 1'b1;
    end
    if (f.done_rise && cmd.removal) c_done = 1'b1;
  endfunction

  // APB MASTER

  function automatic void schedule(Transfer t, longint access);
    forced_t f;
    longint  at;
    if (!t.fire_valid) return;
    at = access + t.fire_offset;
    f = forced.exists(at) ? forced[at] : '{default: 0, offer_port: -1};
    f.epoch_run |= t.fire.epoch_run;
    f.offers += t.fire.offers;
    if (t.fire.offers > 0) f.offer_port = t.fire.offer_port;
    f.done_rise |= t.fire.done_rise;
    f.flit_in |= t.fire.flit_in;
    f.flit_out |= t.fire.flit_out;
    forced[at] = f;
  endfunction

  function automatic void drive_master();
    apb_req.penable = 1'b0;
    if (master_state == MasterSetup) begin
      master_state = MasterAccess;
      apb_req.penable = 1'b1;
      return;
    end
    if (master_state == MasterAccess) begin
      apb_req.penable = 1'b1;
      return;
    end
    if (hold_in_reset && !rst_ni) begin
      apb_req = '0;
      return;
    end
    if (current == null && apb_queue.size() == 0 && random_apb) apb_queue.push_back(random_transfer());
    if (current == null && apb_queue.size() > 0) begin
      current = apb_queue.pop_front();
      gap_left = current.gap;
    end
    if (current == null || gap_left > 0) begin
      if (gap_left > 0) gap_left--;
      apb_req = '0;
      apb_req.paddr = 12'($urandom);
      apb_req.pwdata = $urandom;
      return;
    end
    apb_req.psel = 1'b1;
    apb_req.paddr = current.addr;
    apb_req.pwrite = current.write;
    apb_req.pwdata = current.wdata;
    apb_req.pstrb = 4'($urandom);
    master_state = MasterSetup;
    schedule(current, cycle + 1);
  endfunction

  // STIMULUS HELPERS

  function automatic logic [11:0] random_mapped_addr();
    int unsigned pick;
    pick = urange(0, 99);
    if (pick < 6) return AddrRecordPop;
    if (pick < 14) return AddrIrqStatus;
    if (pick < 20) return AddrIrqEnable;
    if (pick < 28) return AddrOverride;
    if (pick < 32) return AddrRemoval;
    if (pick < 38) return AddrRecordLow;
    if (pick < 44) return AddrRecordHigh;
    if (pick < 48) return AddrRecordCount;
    if (pick < 52) return AddrRecordLost;
    if (pick < 58) return AddrEpoch;
    if (pick < 62) return AddrLabel;
    if (pick < 65) return AddrLink;
    if (pick < 67) return 12'(urange(0, 2) * 4);
    if (pick < 82) return AddrFlitBase + 12'(8 * urange(1, NumNetPorts) + 4 * urange(0, 1));
    return AddrErrorsBase + 12'(4 * urange(0, NumNetPorts));
  endfunction

  function automatic logic [11:0] random_unmapped_addr();
    logic [11:0] addr;
    int          index;
    do addr = {12'($urandom) & 12'hFFC}; while (decode(addr, index) != RegNone);
    return addr;
  endfunction

  function automatic forced_t random_fire();
    forced_t f;
    f = '{default: 0, offer_port: -1};
    case (urange(0, 4))
      0: f.epoch_run = 1;
      1: f.offers = 1;
      2: f.done_rise = 1;
      3: f.flit_in = NumNetPorts'($urandom);
      default: f.flit_out = NumNetPorts'($urandom);
    endcase
    return f;
  endfunction

  function automatic Transfer random_transfer();
    Transfer t;
    t = new();
    t.addr = chance(8) ? random_unmapped_addr() : random_mapped_addr();
    t.write = chance(45);
    t.wdata = $urandom;
    if (t.addr == AddrOverride && chance(50)) t.wdata = 32'(m_override);
    if (t.addr == AddrOverride && chance(50)) t.wdata &= defined_bits(RegOverride);
    if (t.addr == AddrRemoval && chance(70)) t.wdata = 32'(m_removal);
    if (t.addr == AddrIrqEnable && chance(30)) t.wdata = 32'hF;
    t.gap = chance(50) ? 0 : urange(1, 4);
    t.fire_valid = chance(30);
    t.fire_offset = int'(urange(0, 3)) - 1;
    t.fire = random_fire();
    return t;
  endfunction

  function automatic Transfer make_transfer(bit write, logic [11:0] addr, logic [31:0] data);
    Transfer t;
    t = new();
    t.addr = addr;
    t.write = write;
    t.wdata = data;
    t.gap = 0;
    t.fire_valid = 0;
    t.fire = '{default: 0, offer_port: -1};
    return t;
  endfunction

  task automatic wait_done(Transfer t);
    while (!t.done) @(posedge clk_i);
  endtask

  task automatic write_reg(logic [11:0] addr, logic [31:0] data);
    Transfer t;
    t = make_transfer(1, addr, data);
    apb_queue.push_back(t);
    wait_done(t);
  endtask

  task automatic read_reg(logic [11:0] addr, output logic [31:0] data);
    Transfer t;
    t = make_transfer(0, addr, '0);
    apb_queue.push_back(t);
    wait_done(t);
    data = t.rdata;
  endtask

  // Access with events forced relative to its access phase
  task automatic access_with(bit write, logic [11:0] addr, logic [31:0] data, forced_t f, int offset);
    Transfer t;
    t = make_transfer(write, addr, data);
    t.fire_valid = 1;
    t.fire = f;
    t.fire_offset = offset;
    apb_queue.push_back(t);
    wait_done(t);
  endtask

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk_i);
  endtask

  // CHECKS

  function automatic string case_text(logic [11:0] addr, logic [31:0] expected, logic [31:0] seen);
    return $sformatf("address 0x%03h (%s): expected 0x%08h, seen 0x%08h", addr, reg_name(addr), expected, seen);
  endfunction

  function automatic void check_read(Transfer t);
    logic [31:0] now;
    logic [31:0] mask;
    int          index;
    reg_e        kind;
    kind = decode(t.addr, index);
    now = expected_read(t.addr);
    mask = defined_bits(kind);
    if (kind == RegNone) begin
      check_soft(t.rdata == '0, (t.addr[1:0] != 0) ? "unaligned_rdata" : "unmapped_rdata",
                 case_text(t.addr, '0, t.rdata));
      return;
    end
    if (((t.rdata ^ now) & mask) != 0) begin
      check_soft(0, $sformatf("read_%s", kind.name()), case_text(t.addr, now, t.rdata));
      return;
    end
    check_soft((t.rdata & ~mask) == 0, "reserved_bits", case_text(t.addr, now & mask, t.rdata));

    // Counter increments in the read cycle are not in the value
    if (kind == RegFlitIn && flit_in[index-1]) cov_count_read++;
    if (kind == RegFlitOut && flit_out[index-1]) cov_count_read++;
    if (kind == RegRecordLost && status.record_drop) cov_count_read++;
    if (kind == RegErrors && (status.record_push || status.record_drop) && status.event_port == index &&
        status.event_kind != RecordEpochChange)
      cov_count_read++;
    if (kind == RegErrors && t.rdata != 0) cov_errors_read++;

    // Between two pops every read shows one record
    if (kind inside {RegRecordLow, RegRecordHigh}) begin
      int id;
      id = (c_serials.size() > 0) ? c_serials[0] : -1;
      if (id >= 0) begin
        cov_record_read++;
        check_soft(!popped.exists(id), "record_after_pop",
                   $sformatf("%s shows record %0d after its pop", reg_name(t.addr), id));
        if (front_id < 0) front_id = id;
        else check_soft(id == front_id, "record_pair",
                        $sformatf("%s shows record %0d, an earlier read since the last pop showed %0d",
                                  reg_name(t.addr), id, front_id));
      end
    end
  endfunction

  function automatic void check_pulse(int which, bit seen, bit expect_next);
    bit due;
    due = pulse_due[which] == cycle - 1;
    if (due) check_soft(seen, $sformatf("%s_missing", pulse_name[which]),
                        $sformatf("no %s pulse after the access in cycle %0d", pulse_name[which], pulse_due[which]));
    else check_soft(!seen, $sformatf("%s_spurious", pulse_name[which]),
                    $sformatf("%s pulse with no write that asks for it", pulse_name[which]));
    pulse_due[which] = expect_next ? cycle : -1;
  endfunction

  function automatic void check_reset_outputs();
    check_soft(!irq, "reset_irq", "irq_o high during reset");
    check_soft(cmd == '0, "reset_cmd", $sformatf("cmd_o 0x%0h during reset", cmd));
    check_soft(apb_rsp == '0, "reset_apb", $sformatf("pready %0d pslverr %0d prdata 0x%08h during reset",
                                                     apb_rsp.pready, apb_rsp.pslverr, apb_rsp.prdata));
  endfunction

  // One cycle: outputs against the model, then the model and controller step
  longint trace_from;
  longint trace_to;

  function automatic void trace_cycle();
    if (cycle < trace_from || cycle > trace_to) return;
    $display("%0d rst %0d apb %0d%0d%0d a%03h w%08h | rsp r%0d e%0d d%08h | irq %0d | cmd ov %0h w%0d rm %0d pop %0d | st ph %0d a%0d t%0d r%0d ch %0d run %0d push %0d drop %0d port %0d kind %0d cnt %0d done %0d | fi %b fo %b",
             cycle, rst_ni, apb_req.psel, apb_req.penable, apb_req.pwrite, apb_req.paddr, apb_req.pwdata,
             apb_rsp.pready, apb_rsp.pslverr, apb_rsp.prdata, irq, cmd.fault_override, cmd.override_write,
             cmd.removal, cmd.record_pop, status.epoch.phase, status.epoch.active, status.epoch.target,
             status.epoch.route, status.epoch_change, status.epoch_run, status.record_push, status.record_drop,
             status.event_port, status.event_kind, status.record_count, status.removal_done, flit_in, flit_out);
  endfunction

  function automatic void check_cycle(forced_t f);
    bit          access;
    bit          write_pop;
    bit          write_override;
    bit          override_change;
    logic [3:0]  events;
    logic [3:0]  clear;
    int          index;
    reg_e        kind;

    trace_cycle();
    if (!rst_ni) begin
      check_reset_outputs();
      model_reset();
      controller_reset();
      link_prev = link_up;
      if (apb_req.psel && apb_req.penable) cov_reset_access++;
      return;
    end

    check_soft(irq == m_irq, "irq", $sformatf("irq_o %0d, expected %0d (status %b enable %b last cycle)", irq,
                                              m_irq, m_status, m_enable));
    check_soft(cmd.fault_override == MaxNetPorts'(m_override), "cmd_override",
               $sformatf("cmd_o.fault_override 0x%0h, expected 0x%0h", cmd.fault_override, m_override));
    check_soft(cmd.removal == m_removal, "cmd_removal",
               $sformatf("cmd_o.removal %0d, expected %0d", cmd.removal, m_removal));
    check_soft(cmd.record_pop == pop_now || !(c_queue.size() > 0), "cmd_pop_unstable",
               "cmd_o.record_pop changed with the record pulses of the same cycle");
    if (!(apb_req.psel && apb_req.penable && !apb_req.pwrite))
      check_soft(apb_rsp.prdata == '0, "prdata_idle",
                 $sformatf("prdata 0x%08h outside the access phase of a read", apb_rsp.prdata));
    if (irq) cov_irq_high++;

    // APB transfer
    access = apb_req.psel && apb_req.penable;
    write_pop = 0;
    write_override = 0;
    override_change = 0;
    clear = '0;
    if (access) begin
      check_soft(apb_rsp.pready, "pready", $sformatf("pready low in the access phase to 0x%03h", apb_req.paddr));
    end
    if (access && apb_rsp.pready) begin
      kind = decode(apb_req.paddr, index);
      current.done = 1;
      current.rdata = apb_rsp.prdata;
      current.slverr = apb_rsp.pslverr;
      current.access_cycle = cycle;
      if (cycle <= release_cycle + 1 && release_counted != release_cycle) begin
        cov_first_access++;
        release_counted = release_cycle;
      end
      check_soft(apb_rsp.pslverr == (kind == RegNone),
                 (apb_req.paddr[1:0] != 0) ? "unaligned_pslverr" : "pslverr",
                 $sformatf("pslverr %0d on %s to 0x%03h (%s)", apb_rsp.pslverr, apb_req.pwrite ? "write" : "read",
                           apb_req.paddr, reg_name(apb_req.paddr)));
      if (kind == RegNone) cov_unmapped++;
      if (apb_req.pwrite) begin
        writes_done++;
        if (kind != RegNone && !is_writable(kind)) cov_ro_write++;
        case (kind)
          RegOverride: begin
            write_override = 1;
            override_change = apb_req.pwdata[NumNetPorts-1:0] != m_override;
            if (override_change) cov_override_change++;
            else cov_override_same++;
          end
          RegRecordPop: write_pop = 1;
          RegIrqStatus: begin
            clear = apb_req.pwdata[3:0];
          end
          default: ;
        endcase
      end else begin
        reads_done++;
        check_read(current);
      end
      current = null;
      master_state = MasterIdle;
    end

    // Command pulses
    check_pulse(0, cmd.override_write, override_change);
    check_pulse(1, cmd.record_pop, write_pop);
    if (cmd.record_pop && c_queue.size() > 0) popped[c_serials[0]] = 1;
    if (write_pop) front_id = -1;

    // Register model at the end of the cycle
    events = '0;
    events[IrqEpoch] = status.epoch_run;
    events[IrqRecord] = status.record_push;
    events[IrqOverflow] = status.record_drop;
    events[IrqRemoved] = status.removal_done && !m_done_seen;
    for (int b = 0; b < int'(NumIrq); b++) if (clear[b] && events[b]) cov_w1c_event[b]++;

    m_irq = |(m_status & m_enable);
    m_status = (m_status & ~clear) | events;
    m_done_seen = status.removal_done;
    for (int p = 0; p < int'(NumNetPorts); p++) begin
      m_flit_in[p] += 32'(flit_in[p]);
      m_flit_out[p] += 32'(flit_out[p]);
    end
    if ((status.record_push || status.record_drop) && status.event_kind != RecordEpochChange &&
        int'(status.event_port) <= int'(NumNetPorts))
      m_errors[status.event_port]++;
    if (status.record_drop && m_lost != '1) m_lost++;
    if (access && apb_rsp.pready && apb_req.pwrite) begin
      kind = decode(apb_req.paddr, index);
      case (kind)
        RegOverride:  m_override = apb_req.pwdata[NumNetPorts-1:0];
        RegRemoval:   m_removal = apb_req.pwdata[0];
        RegIrqEnable: m_enable = apb_req.pwdata[3:0];
        default:      ;
      endcase
    end

    controller_step(f);
    link_prev = link_up;
  endfunction

  // PER-CYCLE DRIVE

  // Reset requests from the scenario, applied in the middle of a cycle
  bit          reset_request;
  bit          reset_late;          // assert after the outputs are checked, within the phase
  int unsigned reset_length;

  function automatic void assert_reset();
    rst_ni = 1'b0;
    reset_request = 0;
    resets_done++;
    if (reset_late && apb_req.psel && apb_req.penable) cov_reset_mid_access++;
    else if (reset_late && apb_req.psel) cov_reset_mid_setup++;
    else if (master_state == MasterSetup) cov_reset_setup++;
    else if (master_state == MasterIdle) cov_reset_idle++;
    if (current != null && chance(reset_abort_pct)) begin
      current.done = 1;
      current.aborted = 1;
      current = null;
      master_state = MasterIdle;
    end
    $display("%s: reset at cycle %0d%s for %0d cycles", test_name, cycle, reset_late ? " mid-phase" : "",
             reset_length);
  endfunction

  task automatic drive_and_check();
    forced_t f;

    // Reset edges
    if (reset_request && rst_ni && !reset_late) begin
      assert_reset();
    end else if (!rst_ni && reset_length > 0) begin
      reset_length--;
      if (reset_length == 0) begin
        rst_ni = 1'b1;
        release_cycle = cycle;
      end
    end

    drive_master();
    f = forced.exists(cycle) ? forced[cycle] : '{default: 0, offer_port: -1};
    if (forced.exists(cycle)) forced.delete(cycle);

    // Port pulses and link state
    for (int p = 0; p < int'(NumNetPorts); p++) begin
      flit_in[p] = link_up[p] && (f.flit_in[p] || (background && chance(flit_pct)));
      flit_out[p] = link_up[p] && (f.flit_out[p] || (background && chance(flit_pct)));
      if (background && rst_ni && ($urandom % 1000) < link_permille) link_up[p] = !link_up[p];
    end

    drive_status_levels();
    #1;
    drive_status_pulses(f);
    #1;
    check_cycle(f);

    // A transfer in this phase ends at a clock edge that sees the reset
    if (reset_request && rst_ni && reset_late) begin
      #1;
      assert_reset();
      model_reset();
      controller_reset();
    end
  endtask

  always begin
    @(negedge clk_i);
    tick();
    drive_and_check();
  end

  // SCENARIOS

  function automatic void random_straps();
    node = '0;
    extent = '0;
    for (int d = 0; d < int'(NumDims); d++) begin
      extent[d] = sr_coord_t'(urange(1, 15));
      node[d] = sr_coord_t'(urange(0, extent[d]));
    end
  endfunction

  // Straps change only while the block is in reset
  task automatic reset_block(int unsigned length, bit new_straps);
    reset_length = length;
    reset_request = 1;
    while (reset_request || !rst_ni) begin
      @(posedge clk_i);
      if (!rst_ni && new_straps) random_straps();
    end
  endtask

  task automatic read_all();
    logic [31:0] data;
    for (int a = 0; a < 12'h240; a += 4) begin
      int index;
      if (decode(12'(a), index) != RegNone) read_reg(12'(a), data);
    end
  endtask

  // Reset values are read before any event can change them
  task automatic check_reset_values();
    logic [31:0] data;
    bit          saved;
    saved = background;
    background = 0;
    read_reg(AddrIrqStatus, data);
    check(data == 0, $sformatf("IRQ_STATUS 0x%0h after reset, expected 0", data));
    read_all();
    background = saved;
  endtask

  // Every register written with patterns, every unmapped word read and written
  task automatic scenario_map();
    logic [31:0] patterns[4] = '{32'hFFFF_FFFF, 32'h0000_0000, 32'hA5A5_A5A5, 32'h5A5A_5A5A};
    logic [31:0] data;
    background = 0;
    check_reset_values();
    foreach (patterns[i]) begin
      for (int a = 0; a < 12'h240; a += 4) begin
        int index;
        if (decode(12'(a), index) != RegNone && 12'(a) != AddrRecordPop) begin
          write_reg(12'(a), patterns[i]);
          read_reg(12'(a), data);
        end
      end
      write_reg(AddrIrqStatus, 32'hF);
    end

    // Unmapped words and unaligned addresses
    for (int a = 0; a < 4096; a += 4) begin
      int index;
      if (decode(12'(a), index) == RegNone) begin
        write_reg(12'(a), $urandom);
        read_reg(12'(a), data);
      end
    end
    for (int i = 0; i < 64; i++) begin
      logic [11:0] addr;
      addr = random_mapped_addr() | 12'(urange(1, 3));
      if (chance(50)) write_reg(addr, $urandom);
      else read_reg(addr, data);
    end
    read_all();

    // Mirrors and counters with events running
    background = 1;
    for (int i = 0; i < 3; i++) begin
      reset_block(urange(1, 4), 1);
      check_reset_values();
      for (int n = 0; n < 300; n++) begin
        Transfer t;
        t = random_transfer();
        t.fire_valid = 0;
        apb_queue.push_back(t);
        wait_done(t);
      end
      read_all();
    end
  endtask

  // Push until the controller queue is full
  task automatic fill_queue();
    while (c_queue.size() < Depth) begin
      pending_offers = Depth - c_queue.size();
      pending_port = -1;
      wait_cycles(Depth + 2);
    end
  endtask

  task automatic pop_all();
    while (c_queue.size() > 0) write_reg(AddrRecordPop, $urandom);
  endtask

  task automatic make_event(int unsigned bit_index);
    forced_t f;
    f = '{default: 0, offer_port: -1};
    case (bit_index)
      IrqEpoch:    f.epoch_run = 1;
      IrqRecord:   f.offers = 1;
      IrqOverflow: f.offers = 1;
      default:     f.done_rise = 1;
    endcase
    if (bit_index == IrqOverflow) fill_queue();
    if (bit_index == IrqRecord && c_queue.size() >= Depth - 1) pop_all();
    if (bit_index == IrqRemoved) begin
      write_reg(AddrRemoval, 0);
      wait_cycles(3);
      write_reg(AddrRemoval, 1);
      wait_cycles(2);
    end
    forced[cycle + 2] = f;
    wait_cycles(4);
  endtask

  function automatic forced_t event_of(int unsigned bit_index);
    forced_t f;
    f = '{default: 0, offer_port: -1};
    case (bit_index)
      IrqEpoch:    f.epoch_run = 1;
      IrqRecord:   f.offers = 1;
      IrqOverflow: f.offers = 1;
      default:     f.done_rise = 1;
    endcase
    return f;
  endfunction

  // Every meeting case named by the register map, against the model
  task automatic scenario_events();
    logic [31:0] data;
    forced_t     f;
    background = 0;
    check_reset_values();
    write_reg(AddrIrqEnable, 32'hF);

    // W1C and a new event for the bit one cycle before, with and after the access
    for (int b = 0; b < int'(NumIrq); b++)
      for (int offset = -1; offset <= 1; offset++) begin
        make_event(b);
        if (b == IrqOverflow) fill_queue();
        if (b == IrqRecord && c_queue.size() >= Depth - 1) pop_all();
        if (b == IrqRemoved) begin
          write_reg(AddrRemoval, 0);
          wait_cycles(3);
          write_reg(AddrRemoval, 1);
          wait_cycles(2);
        end
        access_with(1, AddrIrqStatus, 32'(1 << b), event_of(b), offset);
        wait_cycles(2);
        read_reg(AddrIrqStatus, data);
        write_reg(AddrIrqStatus, 32'hF);
      end

    // Interrupt enable per bit
    for (int b = 0; b < int'(NumIrq); b++) begin
      write_reg(AddrIrqEnable, 32'(1 << b));
      make_event((b + 1) % NumIrq);
      make_event(b);
      wait_cycles(3);
      write_reg(AddrIrqEnable, 0);
      wait_cycles(2);
      write_reg(AddrIrqEnable, 32'(1 << b));
      write_reg(AddrIrqStatus, 32'hF);
      wait_cycles(2);
    end
    write_reg(AddrIrqEnable, 32'hF);

    // Pop while a record enters: queue with records, empty and full
    pop_all();
    for (int offset = 0; offset <= 1; offset++) begin
      f = '{default: 0, offer_port: -1};
      f.offers = 1;
      pending_offers = 3;
      wait_cycles(6);
      access_with(1, AddrRecordPop, $urandom, f, offset);
      read_reg(AddrRecordCount, data);
      read_reg(AddrRecordLow, data);
      read_reg(AddrRecordHigh, data);
      pop_all();
      access_with(1, AddrRecordPop, $urandom, f, offset);
      read_reg(AddrRecordHigh, data);
      read_reg(AddrRecordLow, data);
      read_reg(AddrRecordCount, data);
      fill_queue();
      access_with(1, AddrRecordPop, $urandom, f, offset);
      read_reg(AddrRecordCount, data);
      read_reg(AddrRecordLost, data);
      read_reg(AddrIrqStatus, data);
      pop_all();
      write_reg(AddrRecordPop, $urandom);
      read_reg(AddrRecordLow, data);
    end

    // Records read between pops
    pending_offers = 6;
    wait_cycles(10);
    for (int i = 0; i < 6; i++) begin
      read_reg(AddrRecordLow, data);
      read_reg(AddrRecordHigh, data);
      read_reg(AddrRecordLow, data);
      write_reg(AddrRecordPop, $urandom);
    end

    // Override writes of a new and of the same value, in every epoch phase
    for (int i = 0; i < 12; i++) begin
      logic [31:0] value;
      value = $urandom & defined_bits(RegOverride);
      write_reg(AddrOverride, value);
      write_reg(AddrOverride, value);
      wait_cycles(urange(0, 20));
      write_reg(AddrOverride, value);
      read_reg(AddrEpoch, data);
    end

    // Counter reads while they count
    for (int p = 1; p <= int'(NumNetPorts); p++)
      for (int offset = -1; offset <= 1; offset++) begin
        f = '{default: 0, offer_port: -1};
        f.flit_in = NumNetPorts'(1 << (p - 1));
        f.flit_out = NumNetPorts'(1 << (p - 1));
        access_with(0, AddrFlitBase + 12'(8 * p), 0, f, offset);
        access_with(0, AddrFlitBase + 12'(8 * p + 4), 0, f, offset);
        read_reg(AddrFlitBase + 12'(8 * p), data);
        read_reg(AddrFlitBase + 12'(8 * p + 4), data);
      end

    // ERRORS per port, pushed and dropped
    for (int p = 0; p <= int'(NumNetPorts); p++) begin
      f = '{default: 0, offer_port: p};
      f.offers = 1;
      pop_all();
      access_with(0, AddrErrorsBase + 12'(4 * p), 0, f, 0);
      read_reg(AddrErrorsBase + 12'(4 * p), data);
      fill_queue();
      access_with(0, AddrErrorsBase + 12'(4 * p), 0, f, 0);
      access_with(0, AddrRecordLost, 0, f, 0);
      read_reg(AddrErrorsBase + 12'(4 * p), data);
      read_reg(AddrRecordLost, data);
    end
    pop_all();
    read_all();

    // Node removal through the controller
    write_reg(AddrRemoval, 0);
    wait_cycles(4);
    write_reg(AddrRemoval, 1);
    for (int i = 0; i < 40; i++) begin
      read_reg(AddrRemoval, data);
      read_reg(AddrEpoch, data);
    end
    read_reg(AddrIrqStatus, data);
    write_reg(AddrRemoval, 0);
    read_reg(AddrRemoval, data);

    // Random traffic with collisions on top
    background = 1;
    random_apb = 1;
    wait_cycles(4000);
    random_apb = 0;
  endtask

  task automatic scenario_random(int unsigned length);
    background = 1;
    random_apb = 1;
    wait_cycles(length);
    random_apb = 0;
    wait_cycles(10);
  endtask

  // Resets at random points of a run of accesses. The access after each one
  // has its setup phase in reset, its setup phase in the release cycle, or
  // follows a transfer held across the reset.
  task automatic scenario_reset();
    background = 1;
    random_apb = 1;
    for (int i = 0; i < 24; i++) begin
      Transfer first;
      int      variant;
      variant = i % 3;
      wait_cycles(urange(20, 300));
      first = make_transfer(chance(50), random_mapped_addr(), $urandom);
      reset_length = urange((variant == 0) ? 2 : 1, 5);
      reset_late = chance(50);
      reset_request = 1;
      while (reset_request) @(posedge clk_i);
      random_apb = 0;
      apb_queue.delete();
      gap_left = 0;
      if (variant != 2 && current != null) begin
        current.done = 1;
        current.aborted = 1;
        current = null;
        master_state = MasterIdle;
      end
      hold_in_reset = (variant == 1);
      apb_queue.push_back(first);
      while (!rst_ni) @(posedge clk_i);
      wait_done(first);
      hold_in_reset = 0;
      if (i % 4 == 1) begin
        background = 0;
        read_all();
        background = 1;
      end
      random_apb = 1;
    end
    random_apb = 0;
    wait_cycles(10);
  endtask

  // MAIN

  function automatic void final_coverage();
    $display("%s: %0d reads, %0d writes, %0d resets", test_name, reads_done, writes_done, resets_done);
    $display("%s: w1c with event %0d/%0d/%0d/%0d, pop with push %0d, pop with push on empty %0d, pop on full %0d",
             test_name, cov_w1c_event[0], cov_w1c_event[1], cov_w1c_event[2], cov_w1c_event[3], cov_pop_push,
             cov_pop_push_empty, cov_pop_full_offer);
    $display("%s: override same %0d, changed %0d, counter reads while counting %0d, nonzero ERRORS reads %0d",
             test_name, cov_override_same, cov_override_change, cov_count_read, cov_errors_read);
    $display("%s: unmapped %0d, RO writes %0d, record reads %0d, irq high %0d cycles", test_name, cov_unmapped,
             cov_ro_write, cov_record_read, cov_irq_high);
    $display("%s: resets before access %0d, idle %0d, mid-setup %0d, mid-access %0d, cycles in reset with an access %0d",
             test_name, cov_reset_setup, cov_reset_idle, cov_reset_mid_setup, cov_reset_mid_access, cov_reset_access);
    $display("%s: resets followed by an access in their first cycle %0d", test_name, cov_first_access);
    check(reads_done > 100 && writes_done > 50, "too few accesses");
    if (scenario == "map") begin
      check(cov_unmapped > 1000, "unmapped addresses not swept");
      check(cov_ro_write > 50, "too few writes to read-only registers");
    end
    if (scenario == "events") begin
      for (int b = 0; b < int'(NumIrq); b++)
        check(cov_w1c_event[b] > 0, $sformatf("no W1C met an event on bit %0d", b));
      check(cov_pop_push > 0 && cov_pop_push_empty > 0 && cov_pop_full_offer > 0, "a pop and push case was missed");
      check(cov_override_same > 0 && cov_override_change > 0, "override cases missed");
      check(cov_count_read >= 2 * NumNetPorts, "too few counter reads in a counting cycle");
      check(cov_errors_read > int'(NumNetPorts), "too few nonzero ERRORS reads");
      check(cov_irq_high > 0, "irq_o never expected high");
    end
    if (scenario == "reset") begin
      check(resets_done >= 24, "too few resets");
      check(cov_first_access >= resets_done,
            $sformatf("only %0d of %0d resets were followed by an access in their first cycle", cov_first_access,
                      resets_done));
      check(cov_reset_access > 0 && cov_reset_mid_access > 0 && cov_reset_mid_setup > 0,
            "a reset point within the transfer was missed");
    end
    if (scenario == "random") check(cov_count_read > 0 && cov_override_same > 0, "random run too thin");
  endfunction

  initial begin : main
    start_test(200000, seed);
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "random";
    if (!$value$plusargs("trace_from=%d", trace_from)) trace_from = -1;
    if (!$value$plusargs("trace_to=%d", trace_to)) trace_to = -1;
    background = 0;
    random_apb = 0;
    flit_pct = 30;
    offer_pct = 4;
    trigger_permille = 4;
    link_permille = 1;
    reset_abort_pct = 50;
    reset_request = 0;
    reset_late = 0;
    reset_length = 0;
    release_cycle = -10;
    release_counted = -10;
    next_serial = 0;
    next_id = 1;
    master_state = MasterIdle;
    current = null;
    gap_left = 0;
    hold_in_reset = 0;
    apb_req = '0;
    link_up = '1;
    flit_in = '0;
    flit_out = '0;
    random_straps();
    model_reset();
    controller_reset();
    drive_status_levels();
    link_prev = link_up;

    // First reset is held from time zero
    reset_length = urange(2, 5);
    while (!rst_ni) @(posedge clk_i);

    case (scenario)
      "map":    scenario_map();
      "events": scenario_events();
      "random": scenario_random(30000);
      "reset":  scenario_reset();
      default:  fail($sformatf("unknown scenario %s", scenario));
    endcase
    final_coverage();
    finish_test();
  end

endmodule
