// Shared configuration, flit, header, credit and sideband types of the router.
package sr_pkg;

  // Some constants serve only one build or only the testbench
  /* verilator lint_off UNUSEDPARAM */

  // CONFIGURATION

  typedef struct packed {
    int unsigned NumDims;        // 3 or 4
    int unsigned BufDepth;       // flit slots per input port
    int unsigned ReservedPerVc;  // slots held back for each VC
    int unsigned LinkLatency;    // W, one-way cycles pin to pin
    int unsigned LinkSkew;       // most cycles between the two ends seeing a link fall
    int unsigned EjectDepth;     // per-class eject queue entries
    int unsigned RecordDepth;    // fault record queue entries
    int unsigned RefreshPeriod;  // cycles between sideband refreshes
  } sr_cfg_t;

  localparam sr_cfg_t SrCfg3d = '{
      NumDims: 3,
      BufDepth: 32,
      ReservedPerVc: 2,
      LinkLatency: 10,
      LinkSkew: 12,
      EjectDepth: 4,
      RecordDepth: 32,
      RefreshPeriod: 64
  };

  localparam sr_cfg_t SrCfg4d = '{
      NumDims: 4,
      BufDepth: 32,
      ReservedPerVc: 2,
      LinkLatency: 10,
      LinkSkew: 12,
      EjectDepth: 4,
      RecordDepth: 32,
      RefreshPeriod: 64
  };

  // WIDTHS

  localparam int unsigned MaxDims = 4;
  localparam int unsigned MaxNetPorts = 2 * MaxDims;
  localparam int unsigned MaxPorts = MaxNetPorts + 1;
  localparam int unsigned MaxPlanes = 3;
  localparam int unsigned MaxSubnets = 2 * MaxPlanes;
  localparam int unsigned CoordWidth = 4;
  localparam int unsigned PortWidth = 4;
  localparam int unsigned FlitDataWidth = 128;
  localparam int unsigned NumClasses = 2;
  localparam int unsigned VcsPerClass = 2;
  localparam int unsigned NumVcs = NumClasses * VcsPerClass;
  localparam int unsigned VcWidth = 2;
  localparam int unsigned EpochWidth = 4;
  localparam int unsigned AgeWidth = 4;
  localparam int unsigned TagWidth = 16;
  localparam int unsigned StabilityWidth = 6;
  localparam int unsigned SidebandWidth = 64;
  localparam int unsigned CreditInitWidth = NumVcs + 1;  // one per VC, then the pool
  localparam int unsigned ApbAddrWidth = 12;
  localparam int unsigned ApbDataWidth = 32;

  localparam logic [PortWidth-1:0] PortLocal = '0;
  localparam logic [AgeWidth-1:0] AgeMax = '1;

  typedef logic [CoordWidth-1:0] sr_coord_t;
  typedef logic [PortWidth-1:0] sr_port_t;
  typedef logic [EpochWidth-1:0] sr_epoch_t;

  // Coordinates are always carried for four dimensions, w is zero in 3D
  typedef sr_coord_t [MaxDims-1:0] sr_coords_t;

  // VC number on a link is {class, vc within class}
  typedef enum logic {
    ClassRequest  = 1'b0,
    ClassResponse = 1'b1
  } sr_class_e;

  typedef enum logic {
    NetInc = 1'b0,
    NetDec = 1'b1
  } sr_net_e;

  typedef enum logic [1:0] {
    LabelSafe   = 2'b00,
    LabelUnsafe = 2'b01,
    LabelFaulty = 2'b10
  } sr_label_e;

  // HEADER AND ROUTE

  typedef struct packed {
    logic               suspect;    // destination already seen dead from one neighbor
    logic               sink;       // receiving router sinks the packet whole
    logic               equal;      // candidates are equal choices, else cand 0 first
    logic [1:0]         plane;      // plane at the receiving router
    sr_net_e            net;        // network at the receiving router
    logic [1:0]         cand_valid;
    sr_port_t [1:0]     cand_port;
  } sr_route_t;

  typedef struct packed {
    logic [TagWidth-1:0] tag;       // NI packet tag, quoted by fault records
    logic [AgeWidth-1:0] age;
    sr_route_t           route;     // route at the receiving router
    sr_epoch_t           epoch;
    logic                ordered;
    sr_class_e           msg_class;
    sr_coords_t          src;
    sr_coords_t          dst;
  } sr_header_t;

  localparam int unsigned HeaderWidth = $bits(sr_header_t);
  localparam int unsigned RouteWidth = $bits(sr_route_t);

  // LINK FLIT AND CREDIT

  typedef struct packed {
    logic                     valid;
    logic [VcWidth-1:0]       vc;
    logic                     head;
    logic                     tail;
    logic                     poison;
    logic [FlitDataWidth-1:0] data;
  } sr_flit_t;

  typedef struct packed {
    logic                       valid;
    logic [VcWidth-1:0]         vc;
    logic [CreditInitWidth-1:0] init;  // bit v: VC v reserved slots free, top bit: pool free
  } sr_credit_t;

  // Local port flit, one channel per class
  typedef struct packed {
    logic                     head;
    logic                     tail;
    logic                     poison;
    logic [FlitDataWidth-1:0] data;
  } sr_local_flit_t;

  // SIDEBAND

  typedef struct packed {
    logic                               reserved;
    logic                               behind;   // outside idle with a far word on a live port
    logic                               toward;   // the output port on this link is in use
    logic [StabilityWidth-1:0]          settled;  // hops out to which every router runs this epoch
    logic                               removal;
    logic [StabilityWidth-1:0]          stability;
    logic [MaxNetPorts-1:0]             alive;   // bit n: network port n, link up and neighbor fault-free
    logic [MaxSubnets-1:0][3:0]         usable;  // per subnet: ld+, ld-, hd+, hd- from bit 0
    logic [MaxSubnets-1:0][1:0]         label;   // sr_label_e per subnet
    sr_epoch_t                          epoch;
  } sr_sb_word_t;

  typedef struct packed {
    logic        valid;
    sr_sb_word_t word;
  } sr_sideband_t;

  // Bit positions inside one usable nibble
  localparam int unsigned UsableLdPlus = 0;
  localparam int unsigned UsableLdMinus = 1;
  localparam int unsigned UsableHdPlus = 2;
  localparam int unsigned UsableHdMinus = 3;

  // FAULT RECORD

  typedef enum logic [2:0] {
    RecordRouteFail   = 3'd0,
    RecordCut         = 3'd1,
    RecordUnconfirmed = 3'd2,
    RecordTruncation  = 3'd3,
    RecordEpochChange = 3'd4
  } sr_record_kind_e;

  typedef struct packed {
    sr_record_kind_e     kind;
    sr_port_t            port;
    logic [VcWidth-1:0]  vc;
    sr_epoch_t           epoch;
    logic [TagWidth-1:0] tag;
    sr_coords_t          src;
    sr_coords_t          dst;
  } sr_record_t;

  // FAULT CONTROL

  typedef enum logic [1:0] {
    EpochIdle     = 2'd0,  // running the active epoch
    EpochLabeling = 2'd1,  // new labels forming in the shadow set
    EpochDraining = 2'd2   // new labels stable, old-epoch heads draining
  } sr_epoch_phase_e;

  // Epoch state seen by every port
  typedef struct packed {
    sr_epoch_phase_e phase;
    sr_epoch_t       active;  // epoch the router runs
    sr_epoch_t       target;  // newest epoch started, equal to active when idle
    sr_epoch_t       route;   // tag of routes computed now, target once its labels are stable
  } sr_epoch_state_t;

  // Record offered by a port, held until taken
  typedef struct packed {
    logic       valid;
    sr_record_t record;
  } sr_record_req_t;

  localparam int unsigned RecordCountWidth = 8;

  // Registers to the reconfiguration controller
  typedef struct packed {
    logic [MaxNetPorts-1:0] fault_override;      // bit n: neighbor on port n + 1 marked faulty
    logic                   override_write;  // pulse, OVERRIDE written
    logic                   removal;         // node-removal command
    logic                   record_pop;      // pulse, drop the front record
  } sr_ctrl_cmd_t;

  // Reconfiguration controller to the registers
  typedef struct packed {
    sr_epoch_state_t               epoch;
    logic                          epoch_change;  // level, as epoch_change_o
    logic                          epoch_run;     // pulse, a new epoch became active
    logic [MaxSubnets-1:0][1:0]    label;         // own active labels
    logic                          removal_done;  // level, removal complete
    logic                          record_valid;  // queue not empty
    sr_record_t                    record;        // front record
    logic [RecordCountWidth-1:0]   record_count;
    logic                          record_push;   // pulse, a record entered the queue
    logic                          record_drop;   // pulse, a record was lost to overflow
    sr_port_t                      event_port;    // port of the record pushed or dropped
    sr_record_kind_e               event_kind;
  } sr_ctrl_status_t;

  // APB

  typedef struct packed {
    logic [ApbAddrWidth-1:0] paddr;
    logic                    psel;
    logic                    penable;
    logic                    pwrite;
    logic [ApbDataWidth-1:0] pwdata;
    logic [3:0]              pstrb;
  } sr_apb_req_t;

  typedef struct packed {
    logic [ApbDataWidth-1:0] prdata;
    logic                    pready;
    logic                    pslverr;
  } sr_apb_rsp_t;

  // ALLOCATION INTERFACES

  // Head waiting for an output VC, at most two candidates
  typedef struct packed {
    logic                          valid;
    logic                          equal;       // either candidate, else pref first
    logic                          pref;        // preferred candidate, chosen at decode
    logic [1:0]                    cand_valid;
    sr_port_t [1:0]                cand_port;
    logic [1:0][VcWidth-1:0]       cand_vc;     // output VC {class, vc} per candidate
    logic [AgeWidth-1:0]           age;
  } sr_va_req_t;

  typedef struct packed {
    logic valid;
    logic cand;
  } sr_va_grant_t;

  // Same-cycle VC allocation result, used to confirm a speculative switch grant
  typedef struct packed {
    logic     valid;
    sr_port_t port;
  } sr_va_win_t;

  typedef struct packed {
    logic                valid;
    logic                spec;     // head still in VC allocation
    sr_port_t            port;
    logic [VcWidth-1:0]  vc;       // output VC
    logic [AgeWidth-1:0] age;
  } sr_sa_req_t;

  // Registered switch grant seen by an input port in stage 4
  typedef struct packed {
    logic               valid;
    logic [VcWidth-1:0] vc;        // input VC read this cycle
    sr_port_t           port;      // output port
  } sr_st_grant_t;

  // Registered crossbar select seen by an output port in stage 4
  typedef struct packed {
    logic               valid;
    sr_port_t           in_port;
    logic [VcWidth-1:0] vc;        // output VC
  } sr_xbar_sel_t;

  // BUILD HELPERS

  function automatic int unsigned num_ports(int unsigned num_dims);
    return 2 * num_dims + 1;
  endfunction

  function automatic int unsigned num_planes(int unsigned num_dims);
    return num_dims - 1;
  endfunction

  function automatic int unsigned last_plane(int unsigned num_dims);
    return num_dims - 2;
  endfunction

  // Port 1 + 2d is d+, port 2 + 2d is d-
  function automatic int unsigned port_dim(sr_port_t port);
    return (int'(port) - 1) / 2;
  endfunction

  function automatic logic port_is_minus(sr_port_t port);
    logic [PortWidth-1:0] unused_port;
    unused_port = port;
    return ~unused_port[0];
  endfunction

  function automatic sr_port_t dim_port(int unsigned dim, logic minus);
    return sr_port_t'(1 + 2 * dim + int'(minus));
  endfunction

  function automatic sr_port_t opposite_port(sr_port_t port);
    return port_is_minus(port) ? port - 1'b1 : port + 1'b1;
  endfunction

  // 3D: P0 = x,y  P1 = z,y.  4D: P0 = x,y  P1 = y,z  P2 = w,z
  function automatic int unsigned plane_ld_dim(int unsigned num_dims, logic [1:0] plane);
    if (num_dims == 3) return (plane == 2'd0) ? 0 : 2;
    case (plane)
      2'd0: return 0;
      2'd1: return 1;
      default: return 3;
    endcase
  endfunction

  function automatic int unsigned plane_hd_dim(int unsigned num_dims, logic [1:0] plane);
    if (num_dims == 3) return 1;
    return (plane == 2'd0) ? 1 : 2;
  endfunction

  function automatic int unsigned subnet_index(logic [1:0] plane, sr_net_e net);
    return 2 * int'(plane) + int'(net);
  endfunction

  // VC within the class for a hop out of a router on the given port
  function automatic logic vc_of(int unsigned num_dims, logic [1:0] plane, sr_net_e net, sr_port_t port);
    logic is_ld;
    if (port == PortLocal) return 1'b0;
    is_ld = (port_dim(port) == plane_ld_dim(num_dims, plane));
    if (is_ld) return (net == NetDec);
    if (num_dims == 3) return (plane != 2'd0);
    return (plane == 2'd2);
  endfunction

  function automatic logic [VcWidth-1:0] link_vc(sr_class_e msg_class, logic vc);
    return {msg_class, vc};
  endfunction

  // Mesh diameter from the extent straps (extent is nodes minus one)
  function automatic int unsigned diameter(int unsigned num_dims, sr_coords_t extent);
    int unsigned sum;
    sum = 0;
    for (int unsigned d = 0; d < num_dims; d++) sum += int'(extent[d]);
    return sum;
  endfunction

  /* verilator lint_on UNUSEDPARAM */

endpackage
