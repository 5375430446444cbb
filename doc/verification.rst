============
Verification
============

The testbench is written in SystemVerilog classes and runs in Verilator 5.052. The reference model and every test were written from ``doc/interface.rst`` by engineers who did not read the RTL bodies. Where the model and the RTL disagreed, the specification decided which one was changed, and the specification was extended wherever it turned out silent. ``make test`` builds every testbench and runs every test listed in ``dv/tests/*.list``. A test passes only when it prints its pass line, ends with exit status zero and made at least one check. A missing line, a crash, a wall-clock time-out or a fired assertion fails it.

Reference model
===============

``dv/model/sr_ref_pkg.sv`` holds the transaction-level model. It computes the route of the specification's route function for any router, arrival port, plane, network, suspect flag and pair of masks, the VC of every hop, and the PN labels of every node from a fault map (link down or node faulty) as the fixpoint of the label rule. A walk helper follows every candidate of every route from a source to a destination and reports failures, loops and paths past a hop bound. The model uses none of the RTL's package functions, so it is an independent implementation of the routing rules.

Testbenches
===========

========================  ==================================================================================================
testbench                 what it does
========================  ==================================================================================================
``tb_route_compute``      compares every field of ``sr_route_compute`` with the model, exhaustively on small meshes
``tb_route_enum``         model only: all pairs on the fault-free meshes, and every single-link fault
``tb_input_port``         one network input port against a modeled link partner, allocators and downstream
``tb_alloc``              the VC and switch allocators together, random and directed
``tb_output_port``        the crossbar, one output port per network port and the local output, against an independent model of the sender rules
``tb_regs``               the APB register block against its own register model and a modeled reconfiguration controller
``tb_label_mesh``         one label engine and reconfiguration controller per node of a 4x4x4, 3x3x3 or 3x3x3x3 mesh, sideband links per the link contract
``tb_mesh``               the 4x4x4 mesh of 64 routers or the 3x3x3x3 mesh of 81, with link partners, NI models and monitors
========================  ==================================================================================================

The mesh testbench contains a link partner per link direction (flits, credits and sideband with W = 10 cycles, a programmable link-up per end, a flush on every drop and a cut at a chosen flit), an NI model per node and class (injection of 1 to 17-flit packets in both classes, ordered flows, random or held ready, end-to-end checks), a credit checker at every sender, and a hop monitor on every network output. The hop monitor checks each head against the model: the port is a candidate of the route the head carried, the link VC follows the VC tables, the rewritten route equals the model's route for the next router, and the other header fields are unchanged. The scoreboard checks that every packet arrives exactly once, complete, in flit order and without interleaving, that ordered flows stay in order, and records the channel dependencies used in each epoch and fails the test on a cycle. Every test has a cycle watchdog and a stall watchdog and ends with a drain check. Runs start from random initial state (``+verilator+rand+reset+2``).

Tests
=====

================================  =================================================================================================
test                              purpose
================================  =================================================================================================
``route_compute_mesh_3d``         every route input on the fault-free 4x4x4 mesh and under every link and node fault on 3x3x3
``route_compute_mesh_4d``         the same for 3x3x3x3 and 2x2x2x3
``route_compute_random_seed*``    random masks and extents
``route_unsafe_destination_3d``   a healthy destination that is unsafe in the packet's subnetwork is reached through ``alive``
``route_enum_3d``, ``_4d``        every pair arrives in the Manhattan distance on fault-free meshes; residual-failure report
``ip*``                           input port: random traffic, full buffer, queued short packets behind a blocked head, sinking, reset in mid-traffic, late link-up and idle drops, decode order and stage timing
``out*``                          output ports: random traffic, reset in mid-traffic, single-VC and multi-VC rates, blocked VCs, cuts and unconfirmed records at link drops, a short link
``alloc*``                        one-hot grants, eligibility, preference, normal over speculative, age levels, fairness, a saturated head behind a worm
``regs_3d_map``, ``regs_4d_map``  every register and pattern, reset values, read-only writes, every unmapped word, unaligned addresses
``regs_*_events_seed*``           each meeting case of the register map, interrupt enables, ``ERRORS`` per port, node removal
``regs_*_random_seed*``           random transfers with controller events forced into the same and neighboring cycles
``regs_3d_reset``, ``_4d_reset``  reset before, within and between transfers, each followed by an access in its first cycle
``mesh_latency_3d``, ``_4d``      head latency from every input of an interior router, local included, on an idle mesh
``mesh_streaming``                17-flit packets leave on consecutive cycles
``mesh_single_vc_stream``         one VC streaming alone, rate against the stated limit
``uniform_3d_seed*``              4x4x4 uniform random, 9-flit packets, both classes, accepted throughput
``uniform_4d_seed*``              3x3x3x3 uniform random, both classes, all checks
``o1_response_drain``             two NIs hold request ready low while responses to them back up; each ejects at least two response flits per credit loop, the guarantee between the classes
``o2_many_to_one``                many sources to one destination in one class
``o3_back_to_back``               short packets queued behind a blocked head in one VC
``backpressure``                  random eject ready everywhere at moderate load
``reset_traffic``                 reset of the whole mesh in mid-traffic, then traffic again
``router_reset_alone_*``          one interior router reset alone at 0.3 offered load, for 400 cycles and then for 40, with both ends of its links down while it is in reset: quiet outputs in reset, an access in the first cycle after, a head offered then taken only after the router runs its epoch, every router on the newest epoch, loss only inside the router and on its links, traffic through it again, counters
``mesh_counters_3d``, ``_4d``     ``FLIT_IN``, ``FLIT_OUT`` and ``ERRORS`` of every router against the monitors after a traffic run
``label_*``                       join after reset, link down at interior, edge and corner links, node faults, two adjacent nodes, override, removal, skewed and repeated flaps, triggers while labeling and draining, a drain bit held, one router reset, random link changes; labels and masks against the model's fixpoint, epoch order, phase rules, the indication and the refresh bound
``reconfig_record_queue*``        records offered by every port in one cycle, overflow, pop while pushing, epoch-change records
``link_down_3d_*``, ``_4d_*``     a link at an interior, edge or corner position goes down at 50% load: cycles until every router runs the new epoch, lost packets each reported by a record
``fault_header_two_hops_past``    a link fails while a worm's header is two hops past it
``fault_next_to_destination``     a dead hd link beside the destination forces a deroute in the last plane
``fault_edge_corner``             faults on a corner link, an edge link and a corner node in turn
``two_adjacent_nodes``            two neighboring nodes fail in the same cycle
``ordered_epoch_change``          ordered flows across two link failures, with the NI waiting for acknowledgements while ``epoch_change_o`` is high
``trigger_during_labeling``, ``trigger_during_drain``  a second fault while routers label or drain the first
``node_removal_mid_traffic``      the node-removal command under traffic, the removal-complete bit and interrupt
``link_down_every_flit``          worms of 1, 2, 5 and 17 flits cut at every flit position, with the flit unsent on the pins or lost on the wire
``link_flap_skewed``              link flaps with the far end up to 12 cycles late or early, and a short bounce
``three_faulty_nodes_3d``         uniform random traffic with three faulty nodes, accepted throughput per live node
================================  =================================================================================================

Output port testbench
=====================

``tb_output_port`` holds ``sr_crossbar``, one ``sr_output_port`` per network port and ``sr_local_output``, built for 3D and 4D. Around them it models the input VCs and both allocators, a link partner per port and the receiver at the far end of every link. The link partner delivers flits and credits in order after a fixed latency of at most W, loses whatever is on the wire when either end falls, lets the two ends fall up to K cycles apart and rise at different cycles, and keeps each end down for at least two cycles. The receiver places every flit in its VC's reserved slots or in the pool, forwards it after three cycles (or after random stalls, or never while its VC is blocked), returns its credit through a credit register and drives the credit-init bits of the Credit-init section. A flit left in its buffer from before the link fell returns no credit.

The specification does not describe the ports between the allocators and the output ports, so the bench assumes the following. A flit selected on ``sel_i`` in cycle t is on ``flit_o`` in t + 1. ``ovc_credit_o`` in cycle t already counts the flit on ``sel_i`` in t and the credit on ``credit_i`` in t - 1. ``ovc_free_o`` is low from the cycle ``alloc_i`` arrives up to the cycle after the tail passes ``sel_i``. A network port may hold its VCs back while its link is down. Allocations reach a network port from the second cycle after its link rises, as the registered ``port_up`` of the input VCs gives, and the local port takes an allocation and a speculative head in the first cycle after reset.

The sender model keeps ``out[v]``, the credit-init state of every VC and of the pool, and the VCs held. It checks:

- every flit on the pins against the flit selected in the cycle before, no flit while the link was down in that cycle, and none that was not granted,
- that a flit counts as sent only with ``link_up_i`` high, and that every flit sent is allowed by the rule of the Credits section,
- ``ovc_credit_o`` against the rule in every cycle, with one cycle of grace after a credit-init bit is taken,
- ``ovc_free_o`` against the VCs held, and that all VCs are released and all credits cleared in the first cycle the link is low,
- that credit-init bits are taken only while the sender waits for them (the receiver repeats them until the first flit arrives),
- at the receiver, that the pool never holds more than 24 flits and no VC more than 16 of them,
- one unconfirmed record for each packet whose tail was sent in the 22 cycles before the link fell and no other record, each held until taken and offered within 400 cycles,
- at the local port, every flit ejected in order per class, held while ``eject_ready_i`` is low, and valid from the cycle after it is selected,
- that outputs stay quiet in reset and that the model restarts with the port after a reset in mid-traffic.

The ``epoch`` field of a record is not compared, because the output port has no epoch input. A second fall within 22 cycles of a rise, the overflow of the record history and a link down for a single cycle are not generated. ``sr_local_input`` has no testbench of its own and is covered by the mesh tests only.

==========================  ============================================================================================
test                        purpose
==========================  ============================================================================================
``out*_random_seed*``       random traffic on every port, backpressure, blocked VCs and link drops at any flit
``out3d_short_link_seed7``  the same with a link latency of one cycle
``out*_reset_seed*``        random traffic with resets in mid-traffic, each followed by an access in its first cycle
``out*_rate_seed*``         one to four VCs streaming without end, ejection in each class alone, a 17-flit packet
``out*_blocked_seed*``      two VCs of one class blocked downstream while the other class streams
``out*_cut_seed*``          22 single-flit tails before a fall, then the link down at every flit of 1, 2, 5 and 17-flit packets, with the flit unsent or lost on the wire
==========================  ============================================================================================

The rates below were measured by ``make test TESTS="out*_rate_seed* out*_blocked_seed*"`` on a 27-cycle credit loop, with the same figures in both builds.

===============================  ==========  ===============
case                             measured    specification
===============================  ==========  ===============
1 VC streaming                   0.667       0.667
2 VCs streaming                  0.889       0.889
3 VCs streaming                  1.000       1
4 VCs streaming                  1.000       1
other class, two VCs blocked     0.222       6 per loop
===============================  ==========  ===============

Rows M30 to M38 of the mutant table were drawn for these units with ``draw_mutants.py`` (four in the output port, one in the crossbar, two in each local port) and written to the table before any of them was run. Each was then run once with ``run_mutants.py``.

=====  =============  ===================  ==========================================================================
row    unit           test                 result
=====  =============  ===================  ==========================================================================
M30    output port    out3d_random_seed1   killed, ``ovc_free_o`` low on a VC that is not held
M31    output port    out3d_random_seed1   killed by the port's own history assertion
M32    output port    out3d_random_seed1   killed, an unconfirmed record not offered within 400 cycles
M33    output port    out3d_random_seed1   killed, a record that no link fall called for
M34    crossbar       out3d_random_seed1   killed by the crossbar's own one-reader assertion
M35    local output   out3d_random_seed1   killed, ``ovc_free_o`` of a local VC stuck low
M36    local output   out3d_random_seed1   killed, ``ovc_free_o`` high on a VC the local port lacks
M37    local input    backpressure         survived (the test passed), see below
M38    local input    backpressure         killed, a route that differs from the model's
=====  =============  ===================  ==========================================================================

M37 removes the branch that raises ``inject_ready_o`` a cycle early for the class whose turn it is, while the skid is full and neither class offers a flit. ``backpressure``, ``o1_response_drain``, ``o2_many_to_one`` and ``mesh_counters_3d`` pass with it, because the next injection then only waits one cycle more. The row is waived (``dv/mutants/waivers.tsv``).

Rows M31 to M33 were retired when the history became one slot per cycle, and M40 when the hold was extended to the take of the last record, because their lines are gone. The output port and input side then got rows M39 to M43, drawn and written to the table before they were run:

=====  =============  ======================  ==========================================================================
row    unit           test                    result
=====  =============  ======================  ==========================================================================
M39    output port    out3d_cut_seed5         killed
M41    output port    out3d_cut_seed5         killed
M42    input VC       link_down_3d_interior   killed by the input VC's record assertion
M43    input buffer   ip3d_x_random_seed1     survived, and also ``ip3d_x_link_seed1`` and ``trigger_during_drain``, waived
=====  =============  ======================  ==========================================================================

M43 marks a head written with the current epoch as old. The head's decode clears the bit again, so the drain only waits a few cycles longer, which no test measures.

Throughput
==========

Each uniform test runs one fixed seed over a sweep of offered loads (0.20 to 0.70 flits per node per cycle, both classes equally, Bernoulli packet injection with unbounded source queues). Every point has a 1,000-cycle warm-up, a measurement window of 2,000 cycles in 3D and 1,500 in 4D, and a full drain with every check on. Accepted throughput is the highest accepted rate of the sweep, because past saturation a wormhole network with a shared pool accepts less than at its peak.

=====================  ======  ======  ======  ======  ======  ======  ======  ======
accepted at load        0.20    0.30    0.40    0.45    0.50    0.55    0.60    0.70
=====================  ======  ======  ======  ======  ======  ======  ======  ======
3D seed 21 before      0.196   0.298   0.396   0.356   0.342   0.312   0.346   0.322
3D seed 22 before      0.202   0.299   0.407   0.353   0.332   0.308   0.289   0.360
3D seed 21             0.196   0.299   0.398   0.434   0.462   0.438   0.434   0.441
3D seed 22             0.202   0.298   0.401   0.441   0.448   0.419   0.424   0.405
=====================  ======  ======  ======  ======  ======  ======  ======  ======

The rows marked before were measured before the sender's limit on each VC's pool share and the choice between equal candidates by output VC state. The other rows are the present design (``make test``, ``uniform_3d_seed21`` and ``uniform_3d_seed22``). The limit removes most of the collapse past saturation and lifts the peak from about 0.40 to about 0.45, but the 3D target of 0.60 is still missed. The 4D tests have no target and are listed in the README.

The 3D figures are fractions of the bisection bound of 1 flit per node per cycle.

Stall accounting
================

``dv/tb/sr_tb_stall.sv`` is a monitor bound into ``tb_mesh``. It watches only the routers' top-level ports and, for every router, prints one table row at the end of each measurement window of the uniform scenarios, followed by a summary line. It counts:

- head latency beyond the idle 4 cycles, from a head on ``flit_i`` (link up) or taken at the local input to its first cycle on ``flit_o`` (link up) or ``eject_flit_o``,
- credit stalls, the cycles in which an output VC carries an open worm, a flit of that packet is held in the router, and the sender rule of the Credits section (``out[v]``, the pool in use, the share limit and credit-init) allows that VC no flit,
- held heads, the cycles with ``inject_valid_i`` high, ``inject_ready_o`` low and a head offered,
- eject idle cycles, in which a class has a packet open on the eject channel and ``eject_valid_o`` is low,
- the pool in use at each network input buffer, flits received less credits returned, above two per VC, as a mean over ports and cycles and a maximum,
- the utilization of the cut between x = 1 and x = 2 (between x = 0 and x = 1 in the radix-3 4D mesh), flits sent across it in both directions over the channels times the window.

Credits are counted at the sender's pins, one cycle ahead of its credit input register, and heads of sunk packets are left out. The credit stall does not cover heads that wait for an output VC.

The figures below are the first measurement (``make test TESTS=uniform_3d_seed21``), taken with the sender's limit on each VC's pool share already in place and before any other change aimed at throughput. Credit stalls, held heads and eject idle cycles are counts per router over the 2,000-cycle window. The excess mean is over all heads, the pool mean over all input buffers and cycles, and the maxima are over all routers.

====  ========  ============  ==========  ============  ===========  ==========  =========  ========  ===============
load  accepted  excess mean   excess max  credit stall  inject held  eject idle  pool mean  pool max  cut utilization
====  ========  ============  ==========  ============  ===========  ==========  =========  ========  ===============
0.20  0.196     0.71          39          14            0.7          94          0.45       17        0.206
0.30  0.297     1.74          87          67            2.5          268         0.82       18        0.302
0.40  0.398     4.51          233         307           10           553         1.70       22        0.417
0.45  0.440     9.36          394         826           28           778         2.89       24        0.449
0.50  0.449     19.5          468         1,930         89           945         4.77       24        0.463
0.55  0.441     26.6          733         2,607         140          969         5.62       24        0.444
0.60  0.428     29.1          850         2,833         188          925         5.67       24        0.436
0.70  0.441     29.9          1,002       2,814         203          992         5.71       24        0.452
====  ========  ============  ==========  ============  ===========  ==========  =========  ========  ===============

From 0.45 on some input buffer has its whole pool in use and the accepted rate stays between 0.43 and 0.45. Credit stalls grow about ninefold from 0.40 to 0.60. The worst router for credit stalls lies in the middle two x columns at every load, for example (2,2,3) with 4,501 stalled cycles at 0.50. Eject idle cycles, in which a delivered packet waits for its next flit, level off near 950 per router from 0.50 on.

Limiting resource
-----------------

The cut is not what saturates. Its channels carry 0.45 flits per cycle at the peak and could carry one. The rate is set by how fast a single worm moves:

- A VC can have at most 18 flits outstanding when it streams alone on a link, and 12, 9 or 7 to 8 when two, three or four VCs stream together (Credits section of the specification). Over the 27-cycle loop a worm therefore moves at most 0.67, 0.44, 0.33 or 0.28 flits per cycle, and a 9-flit packet holds its output VC for 14 to 32 cycles before any blocking downstream.
- An output VC serves one packet at a time, so heads queue behind these slow worms. That is the head excess of 20 to 30 cycles per hop from 0.50 on, and every waiting head keeps its own flits and those behind it in the buffer, which shows up upstream as credit stalls.
- The eject channel of a class also serves one packet at a time and runs at that packet's arrival rate. At 0.50 a router delivers about 900 flits per window and its two eject channels are open, with no flit to offer, for another 945 cycles, so an open eject channel delivers about one flit every two cycles.

The buffer size, the reservation and the 27-cycle loop are fixed by the requirements, and a share scale below two would stop a 17-flit packet from streaming on an idle mesh, so the pool rule is already at its tightest setting. Raising the accepted rate further needs worms that move faster or hold their VC for less time.

Residual routing failures
=========================

The enumeration runs the model's walk for every source and destination pair under every single-link fault. On the fault-free meshes every pair arrives on every path in exactly the Manhattan distance. With one link down, some pairs still reach a failure on some path. ``make test TESTS=route_enum_3d`` (and ``_4d``) writes the full list to ``build/reports/residual_failures_3d.txt`` and ``_4d.txt``.

=====  ======================  ==================================  ============================
build  link faults with pairs  failing pairs                       destination at the down link
=====  ======================  ==================================  ============================
3D     36 of 144               2,144                               1,272
4D     66 of 216               3,348                               2,322
=====  ======================  ==================================  ============================

In 3D they are the y links of the two z faces and the z links of the top y row. A packet for a node next to a dead y link on a z face arrives in the last plane's dec network beside its destination, and its only deroute would reverse the hop it arrived on. The z links of the top row are the case where the last plane's network has no escape at the edge. No path loops or exceeds the hop bound.

Protocol model
==============

The label and epoch protocol was model-checked in rumur (``make model``, outside CI). The sizes, results and what each model leaves out are in the specification under "Protocol model". Its findings became these tests:

- A link flap seen 12 cycles late at the far end starts four epochs, so a 3-bit epoch cannot be compared: ``label_3d_flap_skewed``, ``label_4d_flap_skewed``, ``label_*_flap_repeated`` and ``link_flap_skewed``.
- If the far end of a dead link never sees it go down, every router's rounds wait on it. The link contract now bounds the fall skew at 12 cycles, and the label tests drop the far end up to 12 cycles late.
- A router whose every link is down becomes stable after diameter rounds with no words: ``label_3d_node_fault`` and ``label_4d_node_fault`` cut a node off.
- Counting a round on any fresh word, counting a parked head in the drain count, and a missing bypass of the kept neighbor words were each planted in a copy of a model and caught.

Formal proofs
=============

``make formal`` runs SymbiYosys on three harnesses in ``dv/formal``. Each harness drives the unit's ports with free inputs restricted to what its neighbors in the router can offer, and states its properties as clocked assertions of one expression. The same properties are concurrent SVA inside the units, so every simulation checks them too.

=====================  ================================================================================  ===================================
harness                property                                                                          proof
=====================  ================================================================================  ===================================
``fv_alloc``           every output VC granted to at most one input VC, only when free, and ``alloc_o``  unbounded (k-induction), 3D and 4D
                       matching the grants; one flit per output port and one read per input port, each
                       from a request that had credit
``fv_output_port``     the receiver's buffer is never overrun and no VC holds more than the largest      bounded, 20 cycles, on a 16-flit
                       pool share the rule allows, with link drops and credit-init at any cycle;        buffer with W = 2, enough to fill it
                       no flit leaves while the link is down                                            from reset
``fv_reconfig``        a draining router with stable labels, no drain bit and no new trigger runs the    unbounded (PDR)
                       target epoch in the next cycle; the route epoch is active while labeling and the
                       target otherwise; active only moves to the target; one record taken per cycle;
                       the record count within the queue
=====================  ================================================================================  ===================================

Each harness was checked once against a planted fault in a copy (an allocator that grants a VC that is not free, a pool share scale of 3, a run that waits for an extra condition), and each failed as it should.

Coverage
========

``make coverage`` rebuilds every testbench with Verilator's line and user coverage, runs the whole test list, and reports line and branch coverage of ``rtl/`` from the merged data against the 90% target. It is not part of CI yet.

Mutants
=======

``dv/mutants/mutants.tsv`` holds the one-line faults (deliberate test bugs) for the units whose own tests pass, each applied to a copy and run against the test named in its row by ``make mutants``. ``draw_mutants.py`` draws only lines whose text is unique in their file, so that a row can follow its line when the file changes. Rows whose lines are gone were retired, and their numbers are not reused. Two survivors are waived, each with its reason in ``dv/mutants/waivers.tsv``.

Not yet done
============

- The local input has no testbench of its own. Its mutant rows are caught by mesh tests.
- Coverage is not run in CI.
- The layout (``make pnr``) is not set up.
