============
Verification
============

The testbench is written in SystemVerilog classes and runs in Verilator 5.052. The reference model and every test were written from ``doc/interface.rst`` by engineers who did not read the RTL bodies. Where the model and the RTL disagreed, the specification decided which one was changed, and the specification was extended wherever it turned out silent. ``make test`` builds every testbench and runs every test listed in ``dv/tests/*.list``. A test passes only when it prints its pass line, ends with exit status zero and made at least one check. A missing line, a crash, a wall-clock time-out or a fired assertion fails it.

A test that misses a target of the requirements stays in its list with a mark that names the one check it misses, for example ``xfail=throughput``. A check named by a mark puts its name in brackets at the head of its failure reason. The runner counts a marked test as known, neither passed nor failed, only when the run ended at the testbench's own ``$fatal`` and its one failure report is that check. A time-out, a crash, the cycle watchdog, a fired assertion, a soft check or a failure of any other check fails the test, and so does a failure that does not name the check of the mark. A bare ``xfail`` is refused. The runner keeps the figures of tests that passed or failed only their named check, and leaves out those of a failed test.

===================  ====================================================================================  ============================================================
mark                 tests                                                                                 check
===================  ====================================================================================  ============================================================
``throughput``       ``uniform_3d_seed21``, ``uniform_3d_seed22``                                          peak accepted throughput against 0.60 of the bisection bound
``throughput``       ``three_faulty_nodes_3d``                                                             peak accepted throughput per live node against 0.45
``guard_reach``      ``ip3d_x_cut_queue_seed1``, ``ip3d_y_cut_queue_seed2``, ``ip4d_w_cut_queue_seed3``    at least 30 cut rounds, 20 of them reaching the guard, and a VC held back by it
``run_bound``        ``label_3d_join_ring``                                                                every router runs one epoch within the bound after the last change
``case_steps``       ``seven_ahead_far_3d``, ``seven_ahead_far_4d``                                        every step of the scenario's case is reached
===================  ====================================================================================  ============================================================

The throughput check comes last in its test. The sweep's drains and the run's functional checks (``finish_checks`` and, with faulty nodes, ``fault_finish``) run before it, and the accepted throughput of each load is printed only after they have passed.

Reference model
===============

``dv/model/sr_ref_pkg.sv`` holds the transaction-level model. It computes the route of the specification's route function for any router, arrival port and VC, plane, network, suspect flag and pair of masks, the VC of every hop, the PN labels of every node from a fault map (link down or node faulty) as the fixpoint of the label rule, and the ``usable`` and ``alive`` masks each router advertises, with the dead-end term of the last plane's ld bits. The label engine testbench uses a label map built on the same labels and masks, which keeps the two ends of a link, an ``OVERRIDE`` entry and a removal flag apart. For a port from which a router keeps no word of its target epoch, the label bench marks the port in its own copy of that map, so the neighbor there counts as faulty when the last word received from it advertises removal. The labels of a flagged neighbor are checked against a reference of the bench's own (see Lookahead words and flagged neighbors), and those of a far neighbor are not modeled. A walk helper follows every candidate of every route from a source to a destination and reports failures, loops and paths past a hop bound. A closure helper adds to the dependency graph every hop of every packet state reachable for a destination, including the re-route of a head at any router it waits at. The model uses none of the RTL's package functions, so it is an independent implementation of the routing rules.

Testbenches
===========

========================  ==================================================================================================
testbench                 what it does
========================  ==================================================================================================
``tb_route_compute``      compares every field of ``sr_route_compute`` with the model, exhaustively on small meshes
``tb_route_enum``         model only: every pair on the fault-free meshes, under every single link or node fault and the two-fault corner cases, packets under way when a single fault appears, and the channel dependency graph of each fault set
``tb_input_port``         one network input port against a modeled link partner, allocators and downstream
``tb_alloc``              the VC and switch allocators together, random and directed
``tb_output_port``        the crossbar, one output port per network port and the local output, against an independent model of the sender rules
``tb_regs``               the APB register block against its own register model and a modeled reconfiguration controller
``tb_label_mesh``         one label engine and reconfiguration controller per node of a 4x4x4, 3x3x3 or 3x3x3x3 mesh, sideband links per the link contract
``tb_mesh``               the 4x4x4 mesh of 64 routers or the 3x3x3x3 mesh of 81, with link partners, NI models and monitors
========================  ==================================================================================================

The mesh testbench contains a link partner per link direction (flits, credits and sideband with W = 10 cycles, a programmable link-up per end, a flush on every drop and a cut at a chosen flit), an NI model per node and class (injection of 1 to 17-flit packets in both classes, ordered flows, random or held ready, end-to-end checks), a credit checker at every sender, and a hop monitor on every network output. The hop monitor checks each head against the model: the port is a candidate of the route the head carried (or of its re-route under an epoch that can still be in the mesh), the link VC follows the VC tables, the rewritten route equals the model's route for the next router under the labels of the header's epoch, and the other header fields are unchanged. The model's route for the next router takes the link VC as its arrival VC. A re-route keeps the head's arrival port and VC and clears ``suspect`` when the head's epoch is older than the one it is re-routed under.

A rewritten route that is a failure is accepted only where the Selection section allows it, in idle or for a head re-routed at that router. The monitor takes each router's phase from its sideband words, whose stability count is the diameter only in draining and idle. A re-route that gives the carried route back cannot be told apart from no re-route, and re-routes happen only in draining or idle, so a failure route is accepted when the head was seen re-routed at that router or the router's words showed draining or idle at some time since the head left the router before it. The check therefore catches a failing candidate taken while the router labeled throughout, but not one taken in draining by a head that was never re-routed. A router clears the mask bits of its own dead links at once, while the dead-end term that a dead link sets in a neighbor's ld bits arrives with the far router's word, and not at all in an epoch that router no longer advertises. In the fault tests the next router's word is therefore taken with either, both or neither of the two applied for the links that went down since the header's epoch started. Each fault change (a link that fails or comes back, or a node removal) belongs to the epoch that its trigger routers start for it, and the monitor reads that epoch from their words. A word names the sender's ``target`` epoch, and a router sends no word in the cycle it starts an epoch or in the two cycles after. The epoch of a trigger router is therefore the first epoch, other than the one it advertised before, in its words from two cycles after its own ``link_up_i`` changed (or after the removal command was queued). Of the two ends of a link the older epoch counts. The change enters the fault map of that epoch and of every epoch started after it, and of no older one.

An epoch number gets a new fault map when a router advertises it and no instance of that number was started in the last four epochs. The new map is a copy of the map of the newest epoch, so epoch numbers that two parts of the mesh use apart, or that come round again after 16 epochs, get maps of their own. Two cases need a rule of their own:

- A trigger held while ``target`` is seven epochs ahead of ``active`` starts nothing and reaches the labels of ``target``. When a trigger router keeps advertising its old epoch for 128 cycles, the change goes to that epoch.
- A router in reset has no epoch, and its link changes are no triggers. A change whose ends both lack an epoch, as after a reset of the whole mesh, goes to the newest epoch, because the routers label the epoch they join from the link state as it is then.

A held trigger can leave routers that ran ``target`` before it with labels that lack the change, while routers that label ``target`` later include it, and a router that leaves a flagged neighbor out counts it with the labels of that port's lookahead word, or as unsafe in every subnetwork while the port has none. The monitor therefore keeps, for each epoch number, every label set the specification allows it to have: its fault map, the same map with a held trigger's change for the epochs the held router labels from then on (a trigger counts as held when its router still shows the old epoch 8 cycles after it), and a map for each way in which the neighbors of a group of flagged routers can count them in their epoch. Each set's labels are computed by the reference model.

The bench sees the sideband words on every link, so it keeps for each link direction the port's lookahead word as the receiver can have it: the last word with stable labels that the sender put on the link while both ends were up, or a word one round short while the receiver drains that word's epoch. In a flagged set a left-out router has the labels of that word, and the dead-end term reads the last plane's hd bits of the word, while the PN rule runs for the other routers only. The router counts as unsafe in every subnetwork when the port has no such word or got its first one less than 14 cycles before (the link latency and an allowance of four cycles for the receiver's registers, chosen for the bench and not given by the specification), and a word that was replaced in that time is also tried. A left-out router counts as faulty exactly when its last word advertises removal. A set is made for every combination of these choices over the routers left out at once, up to 64 per epoch and cycle, and the monitor prints a line when it leaves combinations out. A next-hop route is accepted when it matches one of them. A re-route at a labeling router is also tried under the epochs that router advertised since its last idle word. The scoreboard checks that every packet arrives exactly once, complete, in flit order and without interleaving, that ordered flows stay in order, and records the channel dependencies used in each epoch and fails the test on a cycle. Every test has a cycle watchdog and a stall watchdog and ends with a drain check. Runs start from random initial state (``+verilator+rand+reset+2``).

Tests
=====

================================  =================================================================================================
test                              purpose
================================  =================================================================================================
``route_compute_mesh_3d``         every route input, both arrival VCs of every network port included, on the fault-free 4x4x4 mesh and under every link and node fault on 3x3x3
``route_compute_mesh_4d``         the same for 3x3x3x3 and 2x2x2x3
``route_compute_random_seed*``    random masks and extents
``route_unsafe_destination_3d``   a healthy destination that is unsafe in the packet's subnetwork is reached through ``alive``
``route_enum_3d``, ``_4d``        every pair arrives on the fault-free mesh and under every single link fault, with no dependency cycle when every re-route is counted
``route_enum_*_nodes``            the same under every single node fault
``route_enum_*_transition``       packets under way when a single fault appears, failing on any lost packet state
``route_enum_*_reroutes``         the same check with every re-route under the new labels counted in the dependency graph
``route_enum_*_union``            the same check with one dependency graph for every fault set
``route_enum_*_adjacent_nodes``   two adjacent faulty nodes, failing pairs counted, failing on a dependency cycle
``route_enum_*_links_at_node``    two dead links at one node, counted in the same way
``route_enum_*_plane_sets``       two or three dead links in one plane, counted in the same way
``ip*``                           input port: random traffic, full buffer, queued short packets behind a blocked head, sinking, reset in mid-traffic, late link-up and idle drops, decode order and stage timing
``ip*_reroute_suspect_seed*``     heads with ``suspect`` set are re-routed under a newer epoch, either after waiting with every candidate port down while the router labels or at decode with an older epoch, and must carry the model's route with ``suspect`` cleared
``ip*_unused_port_seed*``         a head is decoded while its candidate ports are out of use with a zero lookahead word, and the ports come into use 1 to 20 cycles later with a stable word: the head makes no VC request before that and leaves with the next-hop route of the stable word (design review E10)
``ip*_held_port_seed*``           one candidate's port is held for unconfirmed records: a head leaves on its free other candidate with the route it carried, an equal head moves its preference off the held port, and a lone head on a held port keeps requesting it until the hold ends (E14)
``ip*_cut_queue_seed*``           tails of up to three packets, each on its own output port, are caught unsent while the controller takes no record: every cut record and its fields, no switch request from a VC that holds an output VC while two cut records wait, and a waiting head that keeps its requests (E12)
``out*``                          output ports: random traffic, reset in mid-traffic, single-VC and multi-VC rates, blocked VCs, cuts and unconfirmed records at link drops, a short link
``alloc*``                        one-hot grants, eligibility, preference, normal over speculative, age levels, fairness, a saturated head behind a worm
``alloc*_turnback_seed*``         heads on the last plane's hd+ and ld+ inputs and on the local input leave by their own port (the ld- turn back at the far face is not generated), against other heads for the same ports (no other input asks for its own port, because the allocators do not accept such a request)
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
``trigger_during_labeling``       a second fault while routers label the first
``trigger_during_drain``          a second fault while routers drain the first
``node_removal_mid_traffic``      the node-removal command under traffic, the removal-complete bit and interrupt
``link_down_every_flit``          worms of 1, 2, 5 and 17 flits cut at every flit position, with the flit unsent on the pins or lost on the wire
``link_flap_skewed``              link flaps with the far end up to 12 cycles late or early, and a short bounce
``three_faulty_nodes_3d``         uniform random traffic with three faulty nodes, accepted throughput per live node
``mesh_join_8``, ``mesh_join_9``  the 4x4x4 mesh is cut between z = 1 and z = 2, OVERRIDE writes move the low part on until it runs 8 or 9 epochs after the high part (one link of the low part goes down when the count is odd), and every link of the seam comes back up under traffic inside each part: words never go back in epoch, every router runs one epoch within 3,000 cycles of the first rise, then traffic crosses the seam and every packet arrives once
``mesh_far_face_turn``            streams in each column run along row top - 2 onto the far face towards the far top corner while the hd+ link out of the far face node of that row fails and comes back. The test fails when no head turns back on the ld- port there (Route function, step 8)
``mesh_removal_allocated``        long worms cross an interior node in every dimension with stalling destinations when its removal is commanded. After ``REMOVAL`` bit 1 reads set, no flit may reach, leave or eject at the node, and every packet not bound for it must arrive whole
``removal_fallback_3d``, ``_4d``  the y+ neighbor of a router is removed while heads wait on x+ for a slow neighbor, and x+ falls 5 to 40 cycles after the run: no head may take y+ toward the removed node
``cut_record_*``                  worms of 4 and 5 flits cut 1 and 2 cycles after their head, and a poisoned tail caught unsent: exactly one cut record per packet
``link_flap_burst_3d``, ``_4d``   three or four links of one interior router fall and rise together, four bursts at 50 to 100% load: every router runs the newest epoch within the bound
``far_epoch_drain_3d``, ``_4d``   a router drains seven epochs ahead, held by a local head behind a stalled worm, while its neighbors move two epochs past its target: it must run its target and join them
``seven_ahead_far_3d``, ``_4d``   a router held seven epochs ahead meets, over a rising z+ link, a router of another part labeling eight past its target, with two heads for that router queued at it: every step of the case is recorded and a missing one fails ``case_steps``
``flagged_pair_reroute_*``        the drains of the x+ and y+ neighbors S and R of a router N are held while eight ``OVERRIDE`` writes at N make its epoch far for both, and a packet P routed toward N by its x- neighbor W from N's word of two epochs before waits there for credits until N drains with S and R left out as flagged. N re-routes P, which must be delivered with no record, and once the drains are released every router must run the newest epoch within 3,000 cycles. W stays in draining while P holds its output VC unsent, although Heads and epochs counts only heads not yet allocated as old-epoch heads, so the test does not require W to run the seventh epoch. Every step of the case is recorded and a missing one fails ``case_steps``
``removal_flagged_3d``, ``_4d``   a router held seven ahead and flagged is removed while a neighbor leaves it out, and a packet for it is routed from that neighbor's words: no head toward it after the neighbor's run, no flit into it after completion (``after_removal``), and the packet delivered or sunk with a routing-failure record
``join_two_links_3d``, ``_4d``    the y+ link of a router rises to a router of another part held seven epochs ahead, which reaches the first router's part over one more link only. A packet for the far router waits at the first with y+ its only candidate, 32 flits for the first router's node follow it in its VC, and the worm that holds the far router's drain is released only once their tail has left the x+ neighbor: every step of the case is recorded (``case_steps``), every router runs one epoch within 3,000 cycles of the release, and every packet arrives once (design review G1)
``ip*_dead_neighbor_seed*``       a candidate port whose ``alive`` bit the own word clears, with link and ``port_up`` up: no request names it from the next cycle, a worm already on it streams on, and a head with no other candidate is re-routed in draining or idle and never allocated toward it
``ip*_epoch_far_seed*``           a head arrives in idle, labeling or draining with an epoch 9 to 15 behind ``active``, which serial arithmetic reads as newer than ``target``: it is re-routed with ``suspect`` cleared and never asks for its carried route, asks for no output VC while the router labels, and outside idle counts for the drain until its re-route
``ip*_epoch_between_seed*``       the same for a head whose epoch lies strictly between ``active`` and ``target``, in labeling or draining
``ip*_epoch_active_seed*``        a head of the ``active`` epoch in labeling or draining keeps its carried route and counts for the drain until it is allocated
``ip*_epoch_return_seed*``        a head of the ``target`` epoch is allocated while the router labels and never counts for the drain, and the fall of its port moves ``target`` on: it waits again with an epoch between ``active`` and ``target``, asks for nothing while the router labels, counts for the drain and is re-routed in draining
``label_*_far_eight_drain*``      a router drains with its target seven ahead while its z+ neighbor comes back exactly eight epochs after that target: the z+ port comes into use on the stable far word in draining, and the router runs and the mesh settles
``label_*_join_older_words*``     the seam router of one part drains seven epochs ahead with its drain bit held while the other part runs two epochs past its target, and the seam link between them rises: the other end's seam port must come into use on the held router's stable words, older than its own route epoch (``seam_lookahead``), and the mesh settles
``label_*_flagged_*``             a router drains an epoch far for one or two held neighbors, which it leaves out as flagged: its labels must count them as safe, and its ``usable`` bits toward them must follow their lookahead words (``flagged_labels``)
``label_*_removal_*``             a node completes its removal on one side of a cut mesh, and one link rises between it and a router of the other side eight epochs behind it, so the router leaves the node out as far (``removal_far``) or flagged (``removal_flagged``) with no word of its target kept from it. Its labels, ``alive`` and ``usable`` are compared with the model in draining and after its first run, and in every cycle neither its own word of the route epoch nor a neighbor's lookahead word of it may name the node (``removed_alive``)
================================  =================================================================================================

A head arrives on either VC of a network port, so the route compute sweeps drive ``arrival_vc_i`` with both values there and with VC0 at the local port. Only the 4D hold reads that VC. Run once with a copy of the model that ignores the arrival VC it is given, ``route_compute_mesh_4d`` finds 169,920 of its 24,702,768 routes different from the RTL.

Input port rounds
=================

The ``reroute_suspect``, ``unused_port``, ``held_port`` and ``cut_queue`` scenarios of ``tb_input_port`` send one round of packets at a time and drive the port's neighbors directly. ``port_up_i`` and the lookahead words stand for the label engine, ``ovc_free_i`` and ``ovc_credit_i`` for the output ports, and ``record_ready_i`` for the reconfiguration controller. The VC and switch allocators are modeled by the bench, as in the other scenarios.

- Unused rounds. A port out of use has ``port_up_i`` low and a zero lookahead word. Its stable word has random masks. In 84 of the 120 rounds of ``ip3d_x_unused_port_seed1`` and 94 of the 120 of ``ip3d_y_unused_port_seed2`` the zero word gives another next-hop route than the stable word, so a head forwarded with the route computed at its decode would fail the route check in those rounds.
- Held rounds. A held port has ``ovc_free_i`` and ``ovc_credit_i`` low with ``port_up_i`` high, and the allocator model grants no VC on it. The speculative request of a head whose preferred output VC is held is not checked at the port. The allocator bench takes the rule that a speculative request needs a free VC with a credit as the allocators' own (such a request does not compete), and the signals between the units are not specified.
- Cut rounds. The node is placed inside the mesh so that every network port exists. Each cut packet has 3 to 6 flits and one candidate on a port of its own, and that port falls in the cycle after the packet's tail is read. The controller takes no record until 12 cycles after two cut records first wait, or until every cut tail has been read, and then takes one in every cycle. A record counts as waiting from the cycle after the one in which the specification queues it, which gives the guard one cycle of slack, and a record on offer does not count as waiting, because it has left the queue (Fault records). With that count no round of this scenario has two records behind the one on offer while a VC that holds an output VC has a flit to send, so the guard never holds a worm back and the test's own check that the guard was reached (``guard_reach``) fails. The three tests carry a mark for that check until the scenario reaches that state.

Head epochs
-----------

The bench takes the lookahead words of a head's candidate ports in the cycle of the head's first VC request after its decode or re-route, which it takes as the cycle in which the next-hop routes are computed (Heads and epochs). A forwarded head must carry the epoch of the chosen candidate's word from that cycle, and its route must be the one computed from the same word. No other epoch is accepted, so there is no window in which either of two epochs passes: a word that changes in that very cycle must be taken new, and one that changes after it must not be taken. Outside the round scenarios a word moves on a random port in a quarter of the cycles and on a candidate port of a new head two cycles after the head is on the pins. A test that forwards 20 heads or more fails unless one of them carried an epoch other than the route epoch and, outside the rounds, one chosen word changed in the cycle of the next-hop routes and one between that cycle and the read.

The bench judges the epoch of an arriving head only by its equality with the router's epochs (Heads and epochs). A head of the ``target`` epoch is current, and a head of the ``active`` epoch is old and keeps its route. Any other head is stale. The bench expects it re-routed at its decode, or when it waits again after its port went down, with ``suspect`` cleared, and it must ask for no output VC while the router labels. Outside the rounds every head carries the router's epoch, because a stale head's re-route moves its decode by a number of cycles that the decode model does not follow.

The epoch rounds also check the drain bit of the head's VC in every cycle outside idle, from the fourth cycle after the head is on the pins. A stale head must count while the router labels and, in draining, up to three cycles before its first VC request after the re-route. An old head must count until the cycle before its grant reaches the port. Neither may count from two cycles after that request or grant. In a return round the head of the ``target`` epoch must not count in any cycle before its port falls, and it is checked again as a stale head from the fourth cycle after the fall. The specification gives no exact cycle for the drain bit, so these bounds leave that slack. On the RTL that ordered head epochs by serial arithmetic, every ``far``, ``between`` and ``return`` test fails at its first round (``stale_request`` or ``stale_honored``). The ``active`` tests pass there as well, because for a head of the ``active`` epoch the serial order and the equality rule agree.

Removal across a join
=====================

The ``removal_far`` and ``removal_flagged`` scenarios of ``tb_label_mesh`` check the rule of Sideband that a neighbor with no word of the target epoch kept from it counts as faulty when its last word advertises removal, whatever that word's epoch. The mesh is cut between x = 1 and x = 2 (x = 0 and x = 1 in 4D), the high-side neighbor of the router at (1,1,1) ((0,1,1,1) in 4D) completes its removal, and ``OVERRIDE`` writes on ports that a corner lacks step the two parts until the node runs eight epochs after the router. The link between them then rises. When bit 3 of the node's next epoch is set, its words are far at the router until the router has run its target. Otherwise the node falls behind and its words are flagged. Either way the router keeps no word of its target epoch from the node while it leaves the node out. The router's y+ link is down, so it is unsafe in xy+ exactly when it counts the node as faulty, and a drain bit holds it in draining for up to 500 cycles after the rise.

The bench compares the router's labels, ``alive`` and ``usable`` with the model in its second cycle of draining with the node left out and in the cycle after its first run. In every cycle its own word of the route epoch, and every lookahead word that a neighbor has taken of it, must have the node's ``alive`` bit and ``usable`` bits clear (``removed_alive``). On a copy of the RTL without the rule all four tests fail that check. In 4D the y- neighbor has taken a word of the router's target with a count of 7 that shows the node alive (``label_4d_removal_far`` at cycle 10591, ``label_4d_removal_flagged`` at cycle 6540). In 3D ``label_3d_removal_far`` fails at cycle 11402, where the x- neighbor has taken a word of the router's target with a count of 8 that shows the node alive, and ``label_3d_removal_flagged`` fails at cycle 7083, in the router's own word while it drains.

In ``label_3d_removal_flagged`` and ``label_4d_removal_flagged`` the node runs its own epochs while it leaves the router out as far, and between them its idle word has ``behind`` clear and an epoch that the router's target beats. The router then counts the node in its rounds with no word of the target kept, and only the removal flag of that last word keeps the node out of its own word of the route epoch. The check is named ``removed_counted`` when the node was counted in this way in that cycle or the four before it. With a label engine that counted such a neighbor as safe and not removed, both tests failed that check (cycle 7115 in 3D, 6589 in 4D).

Lookahead words and flagged neighbors
=====================================

The label bench keeps every word received on a port since that end of the link rose. Two checks follow the lookahead word (``neighbor_word_o``) of every port in every cycle, and both are named ``lookahead_rule``:

- A lookahead word that changes on a port in use must be the last word of the route epoch received with stable labels (or with the diameter minus one while draining), or the last stable word received, as of one of the cycles from the one before back to ``TakeCycles`` + 1 = 4 cycles before, or a word that was the port's lookahead word before.
- A stable word received on a port must be the port's lookahead word within 4 cycles, unless a word of a route epoch of those cycles is. So a port comes into use on a neighbor's stable word of any epoch. Words received before the router has an epoch are not followed.

The specification gives no latency from a received word to its lookahead word, so the 4 cycles are the bench's own. The bench does not check that a qualifying kept word of the route epoch is preferred to a later stable word of another epoch.

The bench judges the labels that routers declare stable, run and advertise after a declaration against the PN fixpoint of the epoch. A declaration made while a live neighbor's last word is of an epoch that the router's target beats, flagged or still catching up, is not judged and does not count as the epoch's declaration, because the specification lets such a router count that neighbor as safe until its word of the target comes. A word advertised after a declaration is judged only when it shows stable labels or is sent in idle, and not from a cycle in which such a neighbor was counted until the router declares or runs again, because the neighbor's word of the target reaches the router's own words a few cycles after it arrives. The labels it runs with are still judged.

A draining router that keeps no word of its target from a live neighbor that is flagged or whose last word advertises removal is compared with a reference once everything it counts has held still for 8 cycles (``flagged_labels``). The reference applies the PN rule, the ``usable`` masks with the dead-end term and the ``alive`` bits to what the router counts for each port: faulty for a link down, an ``OVERRIDE`` entry or a removal flag, the labels and masks of the kept word of the target, and for a flagged neighbor safe in the labels, with the ``usable`` bits toward it and the dead-end term taken from the last stable word received on the port, or clear when there is none. The comparison is skipped while a live neighbor is far or has sent no word since its link rose, because such a neighbor counts as safe with no word to take the dead-end term's hd bits from, and while a word of the target was received but is not the last word. That a change of a flagged neighbor's counted word clears the count and the round is not checked.

The ``join_older_words`` scenario cuts the mesh between x = 1 and x = 2 (x = 0 and x = 1 in 4D). The high router next to the seam at y = 1, z = 1 (and w = 1) drains seven epochs ahead of its active one with its drain bit held while the rest of its part runs them, and the low part moves on to two epochs after that target. When the seam link between the two routers rises, the low end starts an epoch that is far for the high end, the high end sets ``behind``, and the low end leaves it out as flagged. Once the low end drains that way, its seam port must be in use with the high end's last stable word, of an epoch older than the low end's route epoch (``seam_lookahead``). The drain bit of the high end is then released, as when a packet that waited at the low end for the seam port has been ejected, and the mesh must settle.

The ``flagged_pair`` and ``flagged_unsafe`` scenarios write ``OVERRIDE`` seven times at a router, toggling its z- entry, while the drain bits of one or two of its neighbors are held and every other router runs each epoch. The held neighbors drain seven epochs past their active one, so the eighth write starts an epoch that is far for them, and the router drains it with them left out as flagged. In ``flagged_pair`` the router is the interior one and its x+ and y+ neighbors are held, with every label safe. In ``flagged_unsafe`` the interior router is held with its x+ and y+ links down, so its words show it unsafe in xy+, and its y- neighbor, whose x- link is down too, is the router checked. That router would be unsafe in xy+ only through the held router's lookahead labels. That router is safe in xy+ in the specification's labels, and its ``usable`` bit toward the held router is clear. Each test checks that its reference differs from counting the flagged neighbors unsafe in every subnetwork (``flagged_pair``) or with their lookahead labels in the own labels (``flagged_unsafe``), and then compares the router's word as above.

With the label engine that took no word older than the route epoch as a lookahead word and counted a flagged neighbor as unsafe in every subnetwork, all six tests fail in ``make test``. ``join_older_words`` fails ``lookahead_rule`` because the low end's seam port stays out of use (cycle 5375 in 3D, 4935 in 4D). ``flagged_pair`` and ``flagged_unsafe`` fail ``flagged_labels`` at a neighbor of a held router whose ``usable`` bits toward it are clear in every subnetwork (cycles 2625 and 3246 in 3D, 2160 and 2782 in 4D). Those runs used a first form of the reference that also counted a flagged neighbor's lookahead labels in the router's own labels. With the present reference, which counts it as safe there, the two tests pass with the present label engine and were not run again with the old one.

Join over two links
===================

The ``join_two_links`` scenario of ``tb_mesh`` builds the case of design review G1. W is the router at (1,1,1) ((1,1,1,1) in 4D), L its y+ neighbor, S the x- neighbor of L, X the x+ neighbor of W and M the x+ neighbor of L. S and L keep only their x links, so L's link to M is the only link between their part and W's, and the y+ link of W is down. A worm from S to X holds L's x+ output VC with its tail withheld, and a local head of L waits for that VC. Seven ``OVERRIDE`` writes at L take every other router to A + 7 while L stays active on A, and two writes at W then take W's part to E = A + 9. The y+ link of W rises at both ends in the same cycle or one cycle apart. W starts E + 1 and drains it while it leaves L out, and X sends P, two flits for L, with y+ its only candidate at W. Q, 32 flits for W from X's y- neighbor, follows P on X's x- port in the same VC. The worm's tail is released only once Q's tail has left X.

The case differs from the review's wording in four points, each forced by the specification's rules:

- M cannot be idle on E before the rise. It leaves L out as flagged from the first write at W on, so it drains E with its run held while the rest of W's part is idle on E. A router whose live neighbor is flagged never runs an epoch that beats that neighbor's target, so no order of writes and link changes avoids this.
- A packet for W injected at X takes the dec network, because its y offset is zero and X is above the bottom row, so it would not share P's VC. Q is therefore sent from X's y- neighbor, whose x- link is down, and reaches X in the inc network.
- The worm enters X from y+ in the dec network and cannot queue behind Q in a VC. The withheld tail stands for that wait.
- The y+ link of W falls with the cut, after the mesh has run its first epoch, because the monitor learns a link fault from a link that falls.

After the rise L's labels of E - 2 change with the new link (a held trigger), so S starts E - 1, sees L flagged and drains E - 1 with its run held.

On the version before lookahead words of any epoch, both tests build every step and fail ``epoch_hang``: P waits at W, its y+ port never comes into use, 16 of Q's 32 flits are in W, L never runs, and W stays in draining (active E, target E + 1) for 16,004 cycles after its first stable word of E + 1 (``join_two_links_3d`` at cycle 21,913, ``join_two_links_4d`` at cycle 21,605, both with E = 10). With the rule P leaves W on y+ 15 cycles after it left X, with L's epoch E - 2, Q's tail leaves X 42 cycles after Q's head, and every router runs one epoch 297 cycles (3D, epoch E + 2) and 177 cycles (4D, epoch E + 1) after the release (``make test``).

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

Blocked scenario
----------------

The ``blocked`` scenario starts right after the drain that ends the first traffic of every test. That drain ends once the sender side is idle, while the far receiver can still hold flits of the first packets and owe their credits. On some seeds flits of VC 1 were still in the receiver when the scenario blocked that VC, so they kept their pool slots for good, and VC 0 then reached only 11 to 15 of its 16 pool slots. The check of the first blocked VC's share failed there. The RTL was not at fault. The scenario now waits until its port's receiver holds no flit and the sender counts none outstanding, and it measures the pool share peaks from that point.

Seeds 1 to 40 of the scenario were run in both configurations, in the ordinary build and in the coverage build (``COVERAGE=1``), with the test binaries called directly:

=========================  ===========================================  =========================
build                      before the change                            after the change
=========================  ===========================================  =========================
3D, ordinary               39 of 40 pass (seed 2 fails)                 40 of 40 pass
4D, ordinary               37 of 40 pass (seeds 9, 20 and 38 fail)      40 of 40 pass
3D, coverage               36 of 40 pass (seeds 1, 11, 27 and 36 fail)  not run
4D, coverage               37 of 40 pass (seeds 14, 19 and 39 fail)     not run
=========================  ===========================================  =========================

Every failure before the change was the share check above. The listed ``out4d_blocked_seed14`` failed only in the coverage build because the two builds drew different random sequences from the same seed, so the same seed built different first traffic. The packet source set a tail's poison bit with ``flit.tail && chance(5)``. In the ordinary build Verilator 5.052 calls ``chance`` for every flit and drops the short circuit, while the coverage build keeps it, because its branch counters split the expression. The two builds therefore consumed a different number of random values per packet from the first packet on. No uninitialized value or race was involved: seed 14 of the 4D ordinary build gives the same output with ``+verilator+rand+reset+0`` and ``+2``, and so does the coverage build. Both benches now draw the poison bit in an ``if`` on the tail flit. The coverage build has not been run again since that change, so it is not yet shown that the two builds now draw the same sequence, and other expressions of the benches may still be evaluated differently.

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

M43 marked a head written with the current epoch as old. The head's decode cleared the bit again, so the drain only waited a few cycles longer, which no test measured. It was waived, and it left the table when the epoch compare of its line was replaced by an equality test, because its line is gone.

Throughput
==========

Each uniform test runs one fixed seed over a sweep of offered loads (0.20 to 0.70 flits per node per cycle, both classes equally, Bernoulli packet injection with unbounded source queues). Every point has a 1,000-cycle warm-up, a measurement window of 2,000 cycles in 3D and 1,500 in 4D, and a full drain with every check on. Accepted throughput is the highest accepted rate of the sweep, because past saturation a wormhole network with a shared pool accepts less than at its peak.

=====================  ======  ======  ======  ======  ======  ======  ======  ======
accepted at load        0.20    0.30    0.40    0.45    0.50    0.55    0.60    0.70
=====================  ======  ======  ======  ======  ======  ======  ======  ======
3D seed 21 before      0.196   0.298   0.396   0.356   0.342   0.312   0.346   0.322
3D seed 22 before      0.202   0.299   0.407   0.353   0.332   0.308   0.289   0.360
3D seed 21 earlier     0.196   0.299   0.398   0.434   0.462   0.438   0.434   0.441
3D seed 22 earlier     0.202   0.298   0.401   0.441   0.448   0.419   0.424   0.405
3D seed 21 last        0.194   0.294   0.366   0.367   0.349   0.351   0.340   0.351
3D seed 22 last        0.199   0.297   0.372   0.339   0.371   0.360   0.340   0.350
3D seed 21             0.196   0.303   0.332   0.303   0.318   0.308   0.282   0.287
3D seed 22             0.201   0.295   0.339   0.292   0.302   0.272   0.293   0.321
=====================  ======  ======  ======  ======  ======  ======  ======  ======

The rows marked before were measured before the sender's limit on each VC's pool share and the choice between equal candidates by output VC state, and the rows marked earlier with both but before the single-fault route rules. The rows marked last are the version before the far face rules, and the last two rows the present design (``make test``, ``uniform_3d_seed21`` and ``uniform_3d_seed22``, in one ``.ci/run``). The far face rules lower the peak from 0.367 and 0.372 to 0.332 and 0.339, which is their fault-free cost. The limit removes most of the collapse past saturation and lifts the peak from about 0.40 to about 0.45. The single-fault route rules take some of the fault-free mesh's routing freedom away and lower the peak to about 0.37. A run of ``uniform_3d_seed21`` on a copy of the design and the model without the face rule peaked at 0.396, so the face rule accounts for about 0.03 of that drop, and the rest has not been traced. The 3D target of 0.60 is missed. The 4D tests have no target and are listed in the README.

The 3D figures are fractions of the bisection bound of 1 flit per node per cycle.

Packet admission trial
----------------------

Packet admission with occupancy caps on the pool was built and run on a copy of the design: the length of a packet in its head and checked at the local input, caps of 15 pool slots per VC and 17 per class in place of the share limit, and a head granted an output VC only when that VC could send ``min(L, 4)`` flits at once, with the plain wormhole rule after 32 refused cycles. It is not part of this version, because it lowered every sweep and failed ``o1_response_drain``. The rows below are from ``make test`` in one ``.ci/run`` on that copy, which also carried the far face rules and the epoch join. The sweeps were stopped after the loads shown.

=====================  ======  ======  ======  ======  ======  ======
accepted at load        0.20    0.30    0.40    0.45    0.50    0.55
=====================  ======  ======  ======  ======  ======  ======
3D seed 21             0.194   0.298   0.270   0.237   0.239   0.227
3D seed 22             0.201   0.300   0.254   0.199   0.213   0.238
three faulty nodes     0.199   0.149   0.098   0.085
=====================  ======  ======  ======  ======  ======  ======

At an offered load of 0.40 the stall accounting of ``uniform_3d_seed21`` gave a head excess of 43.8 cycles on average, 3,822 credit-stall cycles per router and a mean pool in use of 7.7 slots per input buffer, against 4.5, 307 and 1.7 with the share limit (the first stall table below). The caps let one blocked VC keep 15 pool slots and two of them 24, where the share limit leaves a blocked VC less as the pool fills, so we expect the caps rather than admission itself to cause the collapse. That was not separated by a run. ``o1_response_drain`` failed at cycle 8,741 of seed 41, where a held node ejected fewer response flits in five windows than the guarantee of the caps gives.

A second attempt kept admission (T = 4, F = 32) and added the share limit to the caps, so that a VC took no new pool slot once it reached its cap or twice the free pool, in the sender's rule and in the room. Before its RTL the rule was reviewed by one reviewer with no part in it, who found that the admission rates and the guarantee between the classes had not been restated for the share term (one response VC beside two blocked request VCs moves 3.7 to 6.6 flits per credit loop under admission in a one-link cycle model, against 7 slots). The rows below are from one run of ``uniform_3d_seed21`` with the command line of ``dv/run_tests.py`` on a mesh binary linked from an earlier build's testbench objects and that design's router library, because the machine was too loaded for a clean build. ``uniform_3d_seed22`` and ``three_faulty_nodes_3d`` were not run.

=====================  ======  ======  ======  ======  ======
accepted at load        0.20    0.30    0.40    0.45    0.50
=====================  ======  ======  ======  ======  ======
3D seed 21             0.197   0.296   0.257   0.249   0.259
=====================  ======  ======  ======  ======  ======

The peak is 0.296 at 0.30, against 0.332 in this version and 0.298 with the caps alone. At the peak the stall accounting gave a head excess of 3.98 cycles on average, 172 credit-stall cycles per router and a mean pool in use of 1.31 slots, and at 0.40 it gave 41.4 cycles, 1,708 cycles and 6.44 slots. The share limit therefore leaves the collapse as it was with the caps alone. Since the share limit alone is the rule of this version and the caps bind only past 15 pool slots per VC, we attribute the collapse to admission, whose head excess at 0.40 is nine times that of this version (4.5 cycles). ``o1_response_drain`` failed again (seed 41, cycle 8,438, the fewest response flits in a window 71 against 81), while ``mesh_streaming``, ``mesh_single_vc_stream`` (0.531 flits per cycle, the stated 17 per ``28 + T``) and ``mesh_latency_3d`` passed on the same binary.

Both attempts lowered the peak, so packet admission is not part of this version, and the flow control is the share limit of the Credits section.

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

The cut is not what saturates. Before the single-fault route rules its channels carried 0.45 flits per cycle at the peak and could carry one. The rate is set by how fast a single worm moves:

- A VC can have at most 18 flits outstanding when it streams alone on a link, and 12, 9 or 7 to 8 when two, three or four VCs stream together (Credits section of the specification). Over the 27-cycle loop a worm therefore moves at most 0.67, 0.44, 0.33 or 0.28 flits per cycle, and a 9-flit packet holds its output VC for 14 to 32 cycles before any blocking downstream.
- An output VC serves one packet at a time, so heads queue behind these slow worms. That is the head excess of 20 to 30 cycles per hop from 0.50 on, and every waiting head keeps its own flits and those behind it in the buffer, which shows up upstream as credit stalls.
- The eject channel of a class also serves one packet at a time and runs at that packet's arrival rate. At 0.50 a router delivers about 900 flits per window and its two eject channels are open, with no flit to offer, for another 945 cycles, so an open eject channel delivers about one flit every two cycles.

The buffer size, the reservation and the 27-cycle loop are fixed by the requirements, and a share scale below two would stop a 17-flit packet from streaming on an idle mesh, so the pool rule is already at its tightest setting. Raising the accepted rate further needs worms that move faster or hold their VC for less time.

Three faulty nodes
------------------

``three_faulty_nodes_3d`` runs the sweep of the uniform tests on the 4x4x4 mesh with (1,1,1), (2,2,2) and (0,3,2) faulty and counts accepted flits per live node. The rows marked last are the version before the far face rules, and the other two this version, measured by ``make test`` in one ``.ci/run`` (``three_faulty_nodes_3d``, and ``uniform_3d_seed21`` for the fault-free row).

=====================  ======  ======  ======  ======  ======  ======  ======  ======
accepted at load        0.20    0.30    0.40    0.45    0.50    0.55    0.60    0.70
=====================  ======  ======  ======  ======  ======  ======  ======  ======
three faulty, last     0.198   0.276   0.201   0.214   0.255   0.214   0.250   0.246
no faults, last        0.194   0.294   0.366   0.367   0.349   0.351   0.340   0.351
three faulty nodes     0.201   0.296   0.189   0.193   0.219   0.242   0.230   0.210
no faults, seed 21     0.196   0.303   0.332   0.303   0.318   0.308   0.282   0.287
=====================  ======  ======  ======  ======  ======  ======  ======  ======

The peak with three faulty nodes is 0.296 at an offered load of 0.30 (0.276 before the far face rules), so the target of 0.45 is missed. ``uniform_3d_seed22`` peaks at 0.339. The analysis below was made on the version before the far face rules. Versions before the single-fault route rules gave 0.300, 0.462 and 0.448 in the same three tests. The fault-free drop is discussed under Throughput above.

To find the limit we ran ``three_faulty_nodes_3d`` once more with temporary counters at the router ports: flits and held cycles per output VC, cycles in which each head asked for an output VC, hops away from the destination and sunk packets. The counters are not part of the RTL, and the run gave the same accepted rates up to 0.60, where it was stopped. At an offered load of 0.30 they show the following.

- Labels and reconfiguration cost nothing. The faults are isolated, so no live node is unsafe in any subnetwork, and every router runs the new epoch 206 cycles after the faults, well before the sweep starts.
- Detours and losses are rare. Hops away from the destination are 2.7% of all head hops. Over the whole run 61 of about 75,000 packets are sunk, all from (3,2,2) to the top row at x = 0 and all at (1,3,2), where (2,2,2) and (0,3,2) together leave no usable hop, a routing failure that the specification allows with more than one fault.
- The load gathers at the center. (1,1,1) and (2,2,2) are two of the eight central nodes, and the other six carry the last plane's traffic of the x = 1 and x = 2 planes around them. Their 30 links carry 0.42 flits per cycle on average against 0.25 on all other links. The ten busiest links carry 0.66, and 85% of that is last-plane traffic. Their VCs are held by a worm in 56% of the cycles on average, against 15% on the other links, so these links run near the worm rate of the credit loop described above.
- There is little choice near the faults. Only 18% of the heads granted an output VC had two candidates, and 7% at the 16 routers next to a fault, where a head asks for 8.9 cycles on average before its grant against 3.2 elsewhere.
- From 0.40 on the congestion spreads back from the center. The worst input VCs wait for an output VC in up to 1,956 of 2,000 cycles, and the accepted rate falls to 0.20. The eject channels then idle for want of arriving flits and are not the limit.

We tried two changes of the choice between the candidates a route offers. Neither changes the routes themselves.

1. A head whose candidates are not equal ranks them in every cycle as a head with equal candidates does (free with a credit, then free, then held), and in a cycle after one in which candidate 1 ranked higher it offers only candidate 1.
2. The same, and such heads with two candidates also alternate their preferred candidate at decode, as heads with equal candidates do.

======  ===============  ===============  ====
change  three faults     no faults        kept
======  ===============  ===============  ====
1       0.276 at 0.30    0.377 at 0.40    no
2       0.298 at 0.30    0.355 at 0.50    no
======  ===============  ===============  ====

The figures are peaks from ``make test`` (``three_faulty_nodes_3d`` and ``uniform_3d_seed21``) run on a copy of the design with the change. The first change left the fault case as it was, with the same accepted rates to 0.0001 up to 0.30, because the allocator already falls back to candidate 1 when candidate 0 is held, and an output VC that is free without a credit is rare. Its fault-free peak was 0.377 against 0.367 on one seed. The second change moves some y hops from the last plane into the first, where they spread over all x columns. It lifts the fault case by 0.022 but lowers the fault-free peak by 0.012. Both changes also let a head without equal candidates prefer candidate 1, which the Selection section does not allow. Selection alone cannot close the gap to 0.45, since 82% of the heads have one candidate. The fault case needs more routes around central faults in the last plane, or the faster worms that the fault-free target needs as well.

Residual routing failures
=========================

``tb_route_enum`` runs the model's walk, which follows every candidate of every route, for every pair of healthy nodes on the 4x4x4 and 3x3x3x3 meshes. Each test writes its full list to ``build/reports/<test>.txt``. Every test also builds the channel dependency graph of all the walks of each fault set, one channel per link direction and VC, and fails on a cycle. Each figure below comes from ``make test TESTS=<test>`` with the test named in its row.

On the fault-free meshes every pair arrives on every path in the Manhattan distance, except the pairs that take the top row detour of the specification, which arrive in exactly two hops more (144 pairs in 3D, 324 in 4D), and the pairs for the far top corner from a source off the far face, which arrive in two hops more from the row below the top and four from the top row (96 pairs in 3D, 324 in 4D). The graphs of both fault-free meshes are acyclic, and every node is safe in every subnetwork. Every test checks this first, and reports the distinct paths over all pairs (11,036 in 3D, 12,767 in 4D) and the pairs routed over the Manhattan distance (240 and 648).

Single faults leave no failing pair and no dependency cycle. The hop bound is twice the mesh diameter, and no path runs more than 6 hops over the Manhattan distance.

A head that waits at a router can be re-routed there, with the route computed at that router and its arrival port and VC kept, so it goes on holding the channel it arrived on. The single fault tests therefore also add every re-route to the graph of each fault set. From every packet state reachable for a destination, including those reached after an earlier re-route, the head is re-routed under the same labels, and the hops of the new route are added from the channel it holds. The states column counts the packet states visited over all destinations and fault sets, and the next column the re-routes that give another route than the one carried.

=====  ==========================  ==============  =============  ======================
build  test                        fault sets      failing pairs  dependency cycles
=====  ==========================  ==============  =============  ======================
3D     ``route_enum_3d``           144 links       0              0
3D     ``route_enum_3d_nodes``     64 nodes        0              0
4D     ``route_enum_4d``           216 links       0              0
4D     ``route_enum_4d_nodes``     81 nodes        0              0
=====  ==========================  ==============  =============  ======================

=====  ==========================  ================================  ======================  ======================
build  test                        packet states with re-routes      re-routes that change   dependency cycles
=====  ==========================  ================================  ======================  ======================
3D     ``route_enum_3d``           1,705,114                         856                     0
3D     ``route_enum_3d_nodes``     733,020                           0                       0
4D     ``route_enum_4d``           4,320,142                         1,386                   0
4D     ``route_enum_4d_nodes``     1,578,807                         0                       0
=====  ==========================  ================================  ======================  ======================

Before the far face run was added, we ran ``route_enum_4d`` and ``route_enum_4d_nodes`` once on a copy of the model whose 4D hold is keyed on the route carried (a packet entering P1's inc network from P0's inc network) instead of on the arrival. Without re-routes both pass. With re-routes they find cycles under 12 single link faults and 6 single node faults, 18 of the 297 single fault sets, which is the count the design review gives for that case. The re-route edges therefore do reach it.

The transition check takes every packet state reachable on the fault-free mesh (router, arrival port and the route carried there, for every destination), applies each single fault in turn, drops the states that sit at the failed node or came over the failed link or from the failed node, and walks the rest on. The route a packet carries keeps its fault-free candidates, less those whose port is down or whose next-hop route is a failure, and a packet with none left is re-routed with the new labels, keeping its arrival port and VC and with ``suspect`` cleared because its epoch is older. Every later route uses the new labels. For each fault the test also builds one dependency graph of the new routing function together with the paths of these packets, from the channel each one arrived on, and fails on a cycle. None was found. ``route_enum_3d_transition_reroutes`` and ``route_enum_4d_transition_reroutes`` add to that graph the re-route of each of these packets and every re-route under the new labels on the way, as in the single fault tests. They find no cycle and lose no state either (3D 4,538,446 packet states with re-routes and 2,072 changed routes, 4D 10,531,156 and 2,428). ``route_enum_3d_transition_union`` and ``route_enum_4d_transition_union`` keep one dependency graph for all fault sets of the transition check, so that a cycle made of edges from different epochs' routing functions is found too, as the superset of the specification requires. They find none.

=====  ======================================  ==========================  ===========
build  test                                    packet states checked       lost
=====  ======================================  ==========================  ===========
3D     ``route_enum_3d_transition``            1,470,068 (links)           0
                                               629,404 (nodes)             0
4D     ``route_enum_4d_transition``            3,394,665 (links)           0
                                               1,235,682 (nodes)           0
=====  ======================================  ==========================  ===========

No state is lost. Before the far face run and the far top corner rules, the check lost 16 states in 3D and 27 in 4D, all in the face case: a packet in the last plane that had reached the far face by an ld+ hop, with its destination the next node along hd on that face across the failed link. Each y link of the z = 3 face lost one state in the dec network, and the 4 that end in the top row one more in the inc network (in 4D the 18 z links of the w = 2 face and 9 of them). The far face run keeps packets bound for that face out of the last plane's dec network, and the far top corner rules make the inc packets climb the far face from two rows below the top, where the deroute may turn back at that face. The turn back at the far face appears only in the transition graphs, because the dead-end term of the ``usable`` masks keeps packets off such a face node under settled labels. We ran ``route_enum_3d_transition_union`` once on a copy of the model whose deroute turns back at both faces in every row, and it found no cycle either, because no walk makes both turns in one row of one network. That the ld channels of a row stay acyclic only when they turn at one face is therefore an argument of the specification, not a result of these tests.

With two faults the paper's routing-failure cases remain. The tests count them and fail only on a dependency cycle.

=====  =================================  ====================================  =======================  =============
build  test                               fault sets                            sets with failing pairs  failing pairs
=====  =================================  ====================================  =======================  =============
3D     ``route_enum_3d_adjacent_nodes``   144 pairs of adjacent nodes           72                       8,108
3D     ``route_enum_3d_links_at_node``    528 pairs of links at one node        288                      15,272
3D     ``route_enum_3d_plane_sets``       570 sets of 2 or 3 links in a plane   155                      10,473
4D     ``route_enum_4d_adjacent_nodes``   216 pairs of adjacent nodes           126                      12,663
4D     ``route_enum_4d_links_at_node``    972 pairs of links at one node        456                      25,551
4D     ``route_enum_4d_plane_sets``       210 sets of 2 or 3 links in a plane   89                       7,018
=====  =================================  ====================================  =======================  =============

The links at one node include every corner and edge node and every destination behind two of its links. The plane sets take every pair of links, and every run of three links around a square, within the plane instance through coordinate 1 of the other dimensions, for each plane. None of these sets gives a dependency cycle. The adjacent node and plane set tests count every re-route as the single fault tests do and still find none. The links at one node tests do not count re-routes, to stay within their time limit. Run on a copy of the model with the 4D hold rule of the specification removed, ``route_enum_4d`` finds cycles under 12 single link faults, and with every ld hop on VC0 the fault-free check fails on a cycle, so the graph check does detect cycles.

Protocol model
==============

The label and epoch protocol was model-checked in rumur (``make model``, outside CI). The sizes, results and what each model leaves out are in the specification under "Protocol model". Its findings became these tests:

- A link flap seen 12 cycles late at the far end starts four epochs, so a 3-bit epoch cannot be compared: ``label_3d_flap_skewed``, ``label_4d_flap_skewed``, ``label_*_flap_repeated`` and ``link_flap_skewed``.
- If the far end of a dead link never sees it go down, every router's rounds wait on it. The link contract now bounds the fall skew at 12 cycles, and the label tests drop the far end up to 12 cycles late.
- A router whose every link is down becomes stable after diameter rounds with no words: ``label_3d_node_fault`` and ``label_4d_node_fault`` cut a node off.
- Counting a round on any fresh word, counting a parked head in the drain count, and a missing bypass of the kept neighbor words were each planted in a copy of a model and caught.

Formal proofs
=============

``make formal`` runs SymbiYosys on four harnesses in ``dv/formal``. Each harness drives the unit's ports with free inputs restricted to what its neighbors in the router can offer, and states its properties as clocked assertions of one expression. The properties of the units are also concurrent SVA inside the units, so every simulation checks them too. The exceptions are named below.

=====================  ================================================================================  ===================================
harness                property                                                                          proof
=====================  ================================================================================  ===================================
``fv_alloc``           every output VC granted to at most one input VC, only when free, and ``alloc_o``  unbounded (k-induction), 3D and 4D
                       matching the grants; one flit per output port and one read per input port, each
                       from a request that had credit
``fv_output_port``     the receiver's buffer is never overrun and no VC holds more than the largest      unbounded (k-induction), on the
                       pool share the rule allows, with link drops and credit-init at any cycle; a       32-flit buffer
                       returned credit always finds a flit outstanding; the credit counters stay
                       within their limits; no flit leaves while the link is down
``fv_reconfig``        a draining router with stable labels, no drain bit, no run hold and no new        unbounded (PDR)
                       trigger runs the target epoch in the next cycle; the route epoch is active while
                       labeling and the
                       target otherwise; active only moves to the target; one record taken per cycle;
                       the record count within the queue
``fv_drain``           in draining, a head waiting at the front of its input VC is allocated or          unbounded (k-induction), for
                       re-routed within B = R + G cycles; outside labeling a waiting head asks for a VC  G = 16 and G = 64
                       or a re-route in every cycle after its first, and it stops waiting only by a
                       grant or a re-route result
=====================  ================================================================================  ===================================

Credits
-------

The output port harness models the receiver's buffer as one count per VC and returns one credit per cycle for a flit that leaves it, with no wire delay. It sets W = 2 and K = 1, which size only the port's record history. The credit counters do not depend on them, and the hold for records only takes credit away. Flits left in the buffer by a link drop leave without a credit, and credit-init follows the specification's rules under Credit-init. The proof is k-induction at depth 3. It holds because the harness asserts these strengthening invariants, which the proof shows as well:

- The sender's counts agree with one another: the pool in use is the sum of the VCs' pool shares, each share sum matches the counts, no VC passes its largest share, nothing is counted before credit-init, and everything is clear while the link is down.
- While the link is up, each VC's count equals its new flits in the receiver's buffer, plus a flit in the output register, plus a credit in the receiver's credit register or in the sender's credit input register.
- A VC that still holds flits from before a drop has had no credit-init since, and once the pool bit is on its way such a VC holds at most its two reserved flits.
- The grant in the select register passed the credit rule on the counts it meets.

The sender's invariants are SVA in ``sr_output_port`` as well, the last three of them as ``NoCreditHeldWhileDown``, ``FlitOnlyWhileUp`` and ``ReservedOnlyBeforePool``. The receiver model and the link invariants have no SVA in the RTL, because no single unit holds both ends of a link. In simulation the input buffer's own checks stand for them.

Drain progress
--------------

``fv_drain`` holds the real ``sr_input_vc``. The harness drives its inputs as the input buffer's assertions allow, and it models the two units that answer a waiting head:

- The re-route unit answers a request that stays up for R = 12 cycles by the last of them.
- The VC allocator grants a request that has been up for G cycles in the next cycle. G is a condition on the outputs (see the specification, Heads and epochs), so the proof is run for G = 16 and G = 64.

The draining window closes when the epoch state changes or a port goes down, because either returns the router to labeling, and when the mask of neighbors alive in the route epoch changes. That mask comes from the router's own word of the target while it drains, and it changes only with a label change, which also returns the router to labeling. The window therefore opens in the second or third cycle of draining, one cycle after the mask of the target reaches the input VC. Ports may come into use inside the window. The bound is tight: B - 1 fails with a trace for both values of G (28 and 76 hold, 27 and 75 fail). The run also proved these steps, which are SVA in ``sr_input_vc``: ``NoSilentWait``, ``WaitEndsByGrantOrReroute``, and the invariants ``HeadHasCandidate``, ``SentAfterRead``, ``WaitingHeadUnread`` and ``FirstCycleAfterDecode`` that the induction needs. The bound itself is not SVA in the RTL, because it rests on the two modeled answer times.

The proof does not cover:

- the allocator's side of G, that is that the arbiters and the downstream release of output VCs keep a request unanswered for at most G cycles,
- the re-route unit's side of R, which rests on each other VC of the port asking for one re-route in that time,
- heads queued behind an earlier packet of the same VC, and so the time until the whole router has drained.

Planted faults
--------------

Each harness was checked against a planted fault (a deliberate test bug) in a copy of the RTL, and each proof failed as it should. The rows of ``fv_alloc`` and ``fv_reconfig`` were run on an earlier version of the RTL and not again.

==================  =====================================================================  ==================================================
harness             fault                                                                  result
==================  =====================================================================  ==================================================
``fv_alloc``        the allocator grants a VC that is not free                             fails
``fv_output_port``  pool share scale of 3 instead of 2                                     fails, a share invariant at step 9 (BMC, depth 45)
``fv_reconfig``     the run waits for an extra condition                                   fails
``fv_drain``        a head whose candidates are all down asks for a re-route only in idle  fails, ``NoSilentWait`` at step 4
==================  =====================================================================  ==================================================

The allocator harness offers a request from an input port to any output port but its own, except on the last plane's hd+, ld+ and ld- ports, where the route rules let a head turn back and leave by the port it arrived on. These are ports 3, 5 and 6 in 3D and ports 5, 7 and 8 in 4D. A local input offers only VC0 of each class.

Results
-------

The results below are from one run of ``make formal`` (its script ``dv/formal/run_formal.sh``) on the present RTL. Run times were taken on a shared, heavily loaded machine, with each proof on one core.

=========================  ==============  ======================================  =====================
proof                      engine          result                                  run time, wall and CPU
=========================  ==============  ======================================  =====================
``fv_alloc`` 3D            smtbmc, yices   pass, k-induction at depth 4            152 s, 95 s
``fv_alloc`` 4D            smtbmc, yices   pass, k-induction at depth 4            843 s, 382 s
``fv_output_port``         smtbmc, yices   pass, k-induction at depth 3            229 s, 123 s
``fv_reconfig``            abc pdr         pass, unbounded                         46 s, 2 s
``fv_drain`` G = 16        smtbmc, yices   pass, k-induction at depth 32           6 s, 3 s
``fv_drain`` G = 64        smtbmc, yices   pass, k-induction at depth 80           29 s, 10 s
=========================  ==============  ======================================  =====================

The run took 1,305 s of wall time and 615 CPU seconds, at a load average near 30 on 8 cores. The CPU seconds are the closer estimate for one free core, about 10 minutes, and the 4D allocator proof takes most of them. The previous bounded output port proof took 194 s of wall time on a less loaded machine.

Coverage
========

Coverage comes from the same runs as the tests. ``make test COVERAGE=1`` builds every testbench with Verilator's ``--coverage-line`` and ``--coverage-user`` and with the bind modules of ``dv/cover`` whose target module the build contains, and every test writes its own data file to ``build/coverage``. ``make coverage`` then merges those files with ``verilator_coverage`` and runs ``dv/coverage_report.py``, so the suite runs once for both. A plain ``make test`` builds without coverage and without the bind modules, and the runner removes the data files of the tests it runs in either case, so a later report cannot take an older run's data.

Coverage is not yet part of CI. The whole list has never finished under coverage, so the gate below has never passed, and the coverage build of the mesh bench's router block alone takes longer than the half-hour aim of CI allows (see Measured figures).

The report fails on any of the following:

- a line of a data file or of the ``lcov`` output of ``verilator_coverage`` that it cannot parse,
- a selected test that left no data file, unless it is a known issue that failed in this run,
- a test that failed and is not a known issue, and data older than ``rtl/`` or ``dv/cover``,
- an RTL file with procedural blocks but no data,
- a file of ``rtl/`` below 90% of its lines or below 90% of its branches,
- a cover point of its list that is missing from the data or was never hit, and a point of a ``dv/cover`` module that the list does not name.

A test that stops on a failure writes no data. A known-issue test that failed is therefore left out of the figures, which can only lower them, and the report names it.

The figures count what Verilator counts:

- A line is covered when any coverage point on it was hit. Verilator places points in procedural blocks and on conditional operators only, so a continuous assignment without ``?:`` is not measured. ``sr_router.sv``, ``sr_router_3d.sv`` and ``sr_router_4d.sv`` hold only instances and assignments and have no points, and the functions of ``sr_pkg`` get none either.
- A branch is one arm of an ``if`` (including an ``else`` that is not written) or of a conditional operator. Case items count as lines.
- Points are merged over instances and over the 3D and 4D parameter sets, so an arm counts as taken when any instance took it. Code in a generate branch that neither build elaborates has no points.

Exclusions
----------

``dv/cover/exclusions.tsv`` lists the line ranges left out of the line and branch figures, one per row with its file, first and last line, class and reason. The class is ``unreachable`` (by construction, in both builds) or ``simulation-only``, and a row without a reason fails the report. A range that is reachable and untested is never excluded. The file holds no row yet.

Cover points
------------

The cover points of the test plan are SVA ``cover`` statements in bind modules, which reach the design through its module ports only, so internal renames do not break them. The one hierarchical link per module is its ``bind`` statement at the end of the file. The report sums each point over instances, builds and tests and prints its hits, the tests that hit it and how many of those are mesh tests.

=======================  ========================  ==============================================================================
bind module              bound into                points
=======================  ========================  ==============================================================================
``sr_cover_route``       ``sr_route_compute``      ld hop, hd hop, deroute ld+ and ld-, the turn-back deroute at the ld = 0 face,
                                                   escape E1 and E2, the top row detour and its return up the arrival link, the 4D
                                                   hold, failure sink
``sr_cover_reconfig``    ``sr_reconfig``           a record of each kind entering the queue (routing failure, cut, unconfirmed,
                                                   truncation, epoch change), each phase, the changes idle to labeling, labeling
                                                   to draining, draining to idle and draining to labeling, a restart while labeling
``sr_cover_link``        ``sr_output_port``        link down with a head, a body, a tail or a single-flit packet on the pins, and
                                                   with a flit on the wire (sent in the last ``LinkLatency`` cycles)
``sr_cover_mesh``        ``tb_mesh``               a link falls while a worm on it has its head two hops past it, a derouted head
                                                   delivered to a router with a dead link, a link down at a corner and along an
                                                   edge, a corner node failing, two adjacent nodes failing in the same cycle, an
                                                   ordered packet delivered after its source raised ``epoch_change_o``
=======================  ========================  ==============================================================================

A route step is classified from the ports of the route computation (the route offered, the node, destination, arrival port and VC), not from its internal signals, and counts each time a candidate of that kind is offered. Every router's next-hop computation and its re-route computation are counted, the latter also while no re-route is pending, and ``tb_route_compute`` offers every step in its sweeps. The count therefore shows that the RTL produced the step, and the mesh column shows whether a mesh test did.

The mesh points are counted from the mesh's own pins. Packets are followed by the id that the NI models place above the header, and a node counts as failed in the cycle its last link falls. A cycle in which more than half of the routers lose their links is a reset, not a node fault.

Packet admission is not part of this version, so the admission outcomes of the local input (admitted, re-selected, fallback) have no cover points and are not counted.

Measured figures
----------------

The whole list has not yet been run under coverage, so there is no whole-suite figure and the gate has not passed. A whole-list run with the coverage build (``SR_COVERAGE=1 python3 dv/run_tests.py`` with ``SR_JOBS=3``, which is ``make test`` with three jobs) was started on commit ``60a44a0`` on 8 cores shared with layout and other builds, at a load average of 20 to 43. It was stopped after 127 minutes. By then the ``label3d`` bench had built (2,402 s wall, 522 s CPU) and its 21 tests had ended (19 passed, and the two known issues failed as listed in the README), in 427 CPU seconds. The ``mesh3d`` and ``mesh4d`` builds had not finished, because one compile unit of each coverage-built router block (``Vsr_router_3d_vm_classes_Slow_0.cpp``) had used 25 CPU minutes and was still compiling. ``make coverage TESTS="label_3d_*"`` over those 19 data files gives the figures below for the four files that bench contains. The two tests of ``label3d_r3`` that the pattern also selects had not run.

=======================  ============  ========  ==========  ========
file                     lines         %         branches    %
=======================  ============  ========  ==========  ========
``sr_arbiter.sv``        31 of 33      93.9%     3 of 6      50.0%
``sr_fifo.sv``           14 of 14      100.0%    7 of 8      87.5%
``sr_label_engine.sv``   301 of 301    100.0%    90 of 90    100.0%
``sr_reconfig.sv``       146 of 146    100.0%    44 of 46    95.7%
=======================  ============  ========  ==========  ========

In that run every phase and phase change point of ``sr_cover_reconfig`` was hit, and so was ``KindEpochChange``. ``DrainingToLabeling`` was hit once, by one test, so the fallback from draining to labeling (lines 192 and 193 of the present ``sr_reconfig.sv``) is reached. The other record kinds come from the router's ports, which the label bench does not drive. The line numbers in the table of uncovered code below refer to the RTL of that earlier run.

The figures below are from an earlier run of the unit and label tests only, on commit ``ceb66e7``, with the report of that time, which checked only the totals.

=======================  ============  ========  ==========  ========
file                     lines         %         branches    %
=======================  ============  ========  ==========  ========
``sr_arbiter.sv``        33 of 33      100.0%    6 of 6      100.0%
``sr_crossbar.sv``       10 of 10      100.0%    2 of 2      100.0%
``sr_fifo.sv``           14 of 14      100.0%    8 of 8      100.0%
``sr_input_buffer.sv``   237 of 267    88.8%     88 of 102   86.3%
``sr_input_port.sv``     44 of 44      100.0%    8 of 8      100.0%
``sr_input_vc.sv``       159 of 175    90.9%     63 of 80    78.8%
``sr_label_engine.sv``   270 of 270    100.0%    84 of 84    100.0%
``sr_local_output.sv``   4 of 4        100.0%    2 of 2      100.0%
``sr_output_port.sv``    143 of 143    100.0%    26 of 26    100.0%
``sr_ram_1r1w.sv``       2 of 2        100.0%    2 of 2      100.0%
``sr_reconfig.sv``       139 of 141    98.6%     43 of 44    97.7%
``sr_regs.sv``           108 of 108    100.0%    42 of 42    100.0%
``sr_route_compute.sv``  58 of 58      100.0%    28 of 28    100.0%
``sr_sw_alloc.sv``       75 of 75      100.0%    9 of 10     90.0%
``sr_vc_alloc.sv``       62 of 62      100.0%    7 of 8      87.5%
total                    1358 of 1406  96.6%     418 of 452  92.5%
=======================  ============  ========  ==========  ========

``out4d_blocked_seed14`` failed in the coverage build only, and the ``blocked`` scenario failed on a few other seeds of either build. Both came from the testbench. Its drain returned once the sender was idle while the far receiver still held flits, so the VC blocked next kept pool slots for good, and the other VC could not reach its share. The poison bit was drawn as ``flit.tail && chance(5)``, whose right operand Verilator 5.052 evaluates for every flit in the plain build and only for tails in the coverage build, so one seed drew other values in the two builds. The bench now waits for the receiver to empty and draws the poison bit for tails only. Seeds 1 to 40 of ``blocked`` pass in the plain 3D and 4D builds (they failed on seeds 2, and 9, 20 and 38). The coverage builds were not run again after the change.

Uncovered code
--------------

The groups below come from that earlier run. Each was read in the RTL and given one of three classes: unreachable in both builds by construction, assertion or simulation-only code, or reachable and not yet tested. No group of the first two classes was found.

===================  =================  ==============================================================  ==========================
file                 lines              code                                                            reached by
===================  =================  ==============================================================  ==========================
``sr_input_buffer``  286-297, 340-341,  re-route of a waiting head with the new labels                  ``link_down_3d_interior``
                     360-370, 840
``sr_input_buffer``  557-561            a void read leaves as a poisoned tail                           ``link_down_every_flit``
``sr_input_buffer``  703-705, 836-837   rewind and retreat of a head whose output link fell             ``link_down_every_flit``
``sr_input_buffer``  780-783, 791       a record waiting while the record register is full              ``link_down_3d_interior``
``sr_input_buffer``  854-857            drain bits outside the idle phase and for an arriving old head  ``link_down_3d_interior``
``sr_input_vc``      176, 338-343,      a candidate on a fallen port, a worm cut there, truncation      ``link_down_every_flit``
                     371-390, 478-486   and poison of an arriving worm, the sink state
``sr_input_vc``      440-443            re-decode of a re-routed head                                   ``link_down_3d_interior``
``sr_reconfig``      217                join timeout of a router with every link down after reset       none yet, see below
``sr_reconfig``      177-178            draining falls back to labeling within one epoch                not settled, see below
``sr_vc_alloc``      37                 local-port arm of ``can_request``                               see the proposed exclusion
``sr_sw_alloc``      38                 local-port arm of ``can_request``                               see the proposed exclusion
``sr_local_input``   all                no data                                                         any mesh test
===================  =================  ==============================================================  ==========================

The first seven groups are reachable and untested by the unit and label tests. The mesh test named is the one whose scenario in the Tests section we expect to reach it, and this is not yet measured. The join timeout needs a label test that holds every link of one router down from reset for four refresh periods, and no test does that. Draining falls back to labeling only if the labels of one epoch lose stability after the diameter count, and whether the label rule allows that was not worked out. The ``DrainingToLabeling`` cover point watches for it, so it fails the report until a test reaches the fallback or the rule is shown to exclude it.

The local-port arm of ``can_request`` in ``sr_vc_alloc.sv`` line 37 and ``sr_sw_alloc.sv`` line 38 is most likely a point that Verilator folds away for port 0, while the allocator tests drive requests from the local port. This was not confirmed in the generated code, so it is not excluded.

CI time
-------

CI starts ``make formal`` and ``make mutants`` in the background and runs lint, elaboration and ``make test`` meanwhile. The proofs take one core and the mutant rows a quarter of the cores, and the tests take the rest. ``run_tests.py`` starts each test as soon as its own testbench is built and takes its number of jobs from the cores (``SR_JOBS`` or ``--jobs`` override it). It prints the wall time and CPU seconds of every build and test and of the run.

Builds and tests start longest first. The mesh tests go ahead of the others, and within each group the runner orders by the wall times of the last run in its build folder, else by those of ``dv/tests/durations.txt``, else by cycle budget. ``run_tests.py --save-durations`` writes that table after a run, and ``--durations-from`` writes it from the log of a run that did not end. A build starts earlier the later its own time plus its longest test would end, and a free test job takes the longest test whose build is done, whichever build finished first. ``run_mutants.py`` orders its rows the same way, by the build and run time of each row's test, so that the rows on the mesh and label benches start first instead of forming the tail.

The cycle counts in ``dv/tests/*.list`` are watchdog budgets and do not set the length of a scenario, so no test is shortened through them. The length of a throughput sweep (warm-up and window per load) is fixed in ``tb_mesh.sv``, and a shorter window needs a change there and a before and after run of one seed.

Mutants
=======

``dv/mutants/mutants.tsv`` holds the one-line faults (deliberate test bugs) for the units whose own tests pass, each applied to a copy and run against the test named in its row by ``make mutants``. ``draw_mutants.py`` draws only lines whose text is unique in their file and not already in a row, so that a row can follow its line when the file changes. Rows whose lines are gone were retired, and their numbers are not reused. Two survivors are waived, each with its reason in ``dv/mutants/waivers.tsv``.

The route computation was rewritten for the single-fault rules, and the lines of M02 and M03 are gone. Every other row still finds its text exactly once in its file. M44 and M45 were drawn for the route computation with the seed ``route_compute_turn_back``, logged in ``dv/mutants/draws.tsv``, and written to the table before any row was run. M46 to M49 were then drawn for the label engine, which had no row, and M50 and M51 for the input VC, with the seeds ``label_engine`` and ``input_vc``, and written to the table before any of them was run. The table holds 37 rows, 22 of them on control lines.

Retired rows
------------

=============  ===============  =========================================================
row            unit             reason
=============  ===============  =========================================================
M02, M03       route compute    line gone
M12            input buffer     line gone
M17            input VC         line gone
M18            registers        does not build
M23            input VC         line gone
M31 to M33     output port      line gone
M40            output port      line gone
=============  ===============  =========================================================

M22 and M24 to M26 were drawn and left the table before it was committed, and their reasons were not recorded.

Results
-------

The rows below were run on the present RTL, nine of them by ``make mutants`` in one ``.ci/run`` and the other 26 by ``run_mutants.py`` given their row numbers beside it, and every row that is not waived was killed. The switch allocator no longer uses ``sr_arbiter``, so M11 now stands for the VC allocator, whose arbiters still do. M51 survived its drawn test, ``ip3d_x_random_seed1``, and every other ``ip3d_x`` scenario, because the input port bench never decodes a head outside idle with a candidate port up. It was then run against ``link_down_3d_interior``, where ``FirstRequestOnlyInIdle`` fires, and that test is now named in its row.

=====  ===================  ============================  ============================================================
row    unit                 test                          result
=====  ===================  ============================  ============================================================
M01    route compute        route_compute_random_seed1    killed by an assertion of ``sr_route_compute``
M04    route compute        route_compute_random_seed1    killed, 777,573 of 2,000,000 routes differ from the model
M05    route compute        route_compute_random_seed1    killed, 20,992 of 2,000,000 routes differ from the model
M06    VC allocator         alloc3d_random_seed1          killed, a free output VC with requests and no grant
M07    VC allocator         alloc3d_random_seed1          killed by ``AllocOnlyFree``
M08    VC allocator         alloc3d_random_seed1          killed by ``InputVcOneGrant``
M09    switch allocator     alloc3d_random_seed1          killed, a switch grant without a credit
M10    switch allocator     alloc3d_spec_eligible_seed1   killed, a speculative head lost the switch to ineligible heads
M11    VC allocator         alloc3d_random_seed1          killed by ``GrantWhenRequested`` of the VC allocator's arbiter
M13    input port           ip3d_x_random_seed1           killed by ``PoisonedTailWhileDown``
M14    input port           ip3d_x_random_seed1           killed, a credit driven during reset
M15    input port           ip3d_x_random_seed1           killed by ``ReleaseUsedSlot``
M16    input port           ip3d_x_random_seed1           killed, next-hop routes differ from the model
M19    registers            regs_3d_random_seed1          killed, ``ERRORS`` counted on the wrong port
M20    registers            regs_3d_random_seed1          killed, a record pop that no write asked for
M21    registers            regs_3d_random_seed1          killed, the lost-record count reads zero
M27    reconfig controller  label_3d_small_flap_skewed    killed, ``epoch_change_o`` falls one round early
M28    reconfig controller  label_3d_small_flap_skewed    killed by ``JoiningEpochsEqual``
M29    reconfig controller  label_3d_small_flap_skewed    killed, the active epoch changes outside a run
M30    output port          out3d_random_seed1            killed, ``ovc_free_o`` low on a VC that is not held
M34    crossbar             out3d_random_seed1            killed by ``OneReaderPerInput``
M35    local output         out3d_random_seed1            killed, ``ovc_free_o`` of a local VC stuck low
M36    local output         out3d_random_seed1            killed, ``ovc_free_o`` high on a VC the local port lacks
M37    local input          backpressure                  waived, not run (``waivers.tsv``)
M38    local input          backpressure                  killed, a next-hop route that differs from the model
M39    output port          out3d_cut_seed5               killed, ``ovc_free_o`` high on a held VC
M41    output port          out3d_cut_seed5               killed, a record that no link fall called for
M42    input port           link_down_3d_interior         killed by ``PacketRecordSlotFree``
M44    route compute        route_compute_random_seed1    killed, 44,896 of 2,000,000 routes differ from the model
M45    route compute        route_compute_random_seed1    killed, 49,484 of 2,000,000 routes differ from the model
M46    label engine         label_3d_random_seed14        killed, a join after reset does not settle within the bench's bound
M47    label engine         label_3d_random_seed14        killed by ``SettledOnlyInIdle``
M48    label engine         label_3d_random_seed14        killed, a join after reset does not settle within the bench's bound
M49    label engine         label_3d_random_seed14        killed by ``NewerIsNewer``
M50    input VC             ip3d_x_random_seed1           killed, forwarded ages out of range
M51    input VC             link_down_3d_interior         killed by ``FirstRequestOnlyInIdle``
=====  ===================  ============================  ============================================================

Synthesis and layout
====================

``make synth`` runs the OpenROAD flow's synthesis of both builds on ASAP7 and times the netlist with OpenSTA at 1.875 ns, with an ideal clock and no wire load, every router pin on the budget of ``syn/constraint.sdc``. ``SR_SYNTH_CORES`` sets the flow's core count (default ``nproc``). Yosys is run with a 16 GB stack, because the 4D build crashed it with signal 11 under the default stack and once under an unlimited one.

The switch allocator ranks every pair of requesters in each arbiter from their levels and the last winner before the requests arrive, so each grant is one AND over the other requests. The previous form, a level mask followed by a round-robin priority chain in each of its two stages, was the worst path of the 4D build (crossbar select register, output port credit, both arbiter stages, last-grant register). The grants are unchanged cycle for cycle. A SymbiYosys miter of the two versions of ``sr_sw_alloc`` (abc pdr, 3D) proved their outputs equal from reset, the 4D miter was stopped undecided, and ``fv_alloc`` and the ``alloc*`` tests pass on the new form.

=====  ========  ===========  ================  ==============  ==================================================
build  cells     area (um2)   setup WC (ps)     hold BC (ps)    worst path
=====  ========  ===========  ================  ==============  ==================================================
3D     379,166   51,098       +169.7            +1.1            ``node_i`` to ``apb_rsp_o`` in the register block
4D     n/a       n/a          n/a               n/a             not finished, technology mapping had not ended 90 minutes after the run started
=====  ========  ===========  ================  ==============  ==================================================

In the 3D build the worst register-to-register path is now +369.6 ps, from a port-up register of the local input to an input-stage last-grant register of the switch allocator. Before the change it was +67.7 ps. The 3D figures are from ``make synth BUILDS=3d`` on the version before the re-route of returned heads, the one cut record per packet and the ``behind`` flag, node removal change included. With the switch allocator change alone the build gave 378,710 cells and +126.9 ps on the same pin path. The switch allocator alone, synthesized with its unit port budgets (``syn/run_flow.sh synth sr_pnr_sw_alloc``), went from -129.4 ps (5,602 cells) to +192.1 ps (5,718 cells, 605.4 um2) at the slow corner, with hold +38.5 ps at the fast corner.

Gate-level checks
-----------------

``make gate`` takes the 3D netlist of the last ``make synth``. It starts the netlist from X in Icarus and checks that every control output is known after reset, then runs ``mesh_latency_3d`` in Verilator with the netlist as the router at node 21 of the 4x4x4 mesh and RTL routers elsewhere. The netlist is a hierarchical block whose C++ is split into functions of at most 2,000 statements and compiled with ``SR_GATE_BUILD_JOBS`` jobs (default 3).

==========================  ========================================================================================
check                       result on the 3D netlist of ``make synth BUILDS=3d`` of this version
==========================  ========================================================================================
``gate_reset``              pass
``gate_mesh_latency_3d``    not finished: its three hierarchical blocks were verilated side by side at about 4.5 GB
                            each, and the build was stopped after 23 minutes to leave the memory to CI. No C++ had
                            been compiled. An earlier try on the previous netlist was stopped in the same way.
==========================  ========================================================================================

Layout
------

``make pnr`` lays out each unit wrapper on its own with the stock flow, and ``make pnr-report`` reads the results. Unit outputs to other units have an output minimum of minus the 20 ps input minimum, so the hold checks of a path between two units meet as the setup budgets do, and the flow repairs hold to 25 ps (``HOLD_SLACK_MARGIN``), because the BC hold slack of unit outputs came out up to 18 ps lower after detailed routing than the global route estimate. The reconfiguration controller is repaired to 40 ps, because its status outputs lost 25 ps. The units were laid out one to three at a time on a machine shared with other builds. The label engine, the reconfiguration controller and the output port are laid out after a second timing change of this version, the input port and the local input once on this version, and the other six units before the epoch rule changes, which did not touch them. Slack is in ps.

=================  =======  =========  ========  ========  =======  =======  ===  ========  =======
unit               cells    area um2   setup WC  setup BC  hold WC  hold BC  DRC  unrouted  minutes
=================  =======  =========  ========  ========  =======  =======  ===  ========  =======
register block     4,751    624.5      +32.2     +227.1    +36.3    +15.4    0    0         14.4
crossbar           9,543    888.2      +173.6    +330.5    +67.2    +33.8    0    0         24.6
route computation  568      50.8       +218.0    +610.2    +72.2    +33.0    0    0         4.7
VC allocator       17,630   1,744.8    -423.3    +156.5    +38.6    +8.8     0    0         45.6
switch allocator   6,753    667.6      +23.7     +216.8    +51.1    +9.4     0    0         28.0
local output       5,018    748.4      +6.0      +52.3     +41.1    +9.6     0    0         15.3
output port        8,519    1,223.7    -4.0      +46.9     +48.9    +6.0     0    0         34.9
reconfiguration    10,537   1,576.9    +6.6      +207.2    +70.5    +16.2    0    0         52.4
input port         46,916   6,091.4    -267.9    -26.9     +76.9    +36.4    0    0         78.3
label engine       22,549   2,678.1    -258.7    -45.0     +65.2    +21.1    0    0         29.0
local input        46,195   5,908.8    -273.0    -20.4     +79.2    +36.0    0    0         193.4
=================  =======  =========  ========  ========  =======  =======  ===  ========  =======

The reconfiguration controller's and the output port's detailed routing was killed once when memory ran out and resumed from the global route, and their minutes add both parts. The input port was resumed at detailed routing from a global route of the same RTL made earlier, and its minutes cover detailed routing and the finish. Its detailed routing peaked at 13.2 GB and the local input's at 12.2 GB.

The second timing changes keep every port's value in every cycle. Each was run against the unit's tests and proof, and compared with the old unit outside the repository: a Yosys equivalence proof (``equiv_make``, ``equiv_simple``, ``equiv_induct``) of the output port for both builds, random co-simulation of the label engine (8 seeds of 200,000 cycles) and of the VC allocator (3,000,000 cycles in 3D and 2,000,000 in 4D), and an unbounded proof of the reconfiguration controller with a four-entry record queue (the 32-entry queue reached 14 steps in a bounded check). Each comparison failed on a planted change of a copy, except the controller's, which was not tried that way.

- Reconfiguration controller: the record count in ``status_o`` was a population count of the queue's valid flags (-90.3 ps) and is now a register updated with push and pop (``RecordCountIsQueueCount``). The record arbiter's grant is decoded from the last-winner register (``GrantIsRoundRobin`` compares it with the shared arbiter). Its worst path is now +6.6 ps, from a record offer to its ready.
- Output port: the credit outputs are computed for each VC the grant can charge and for none, and ``sel_i`` picks one set at the end (``PickedCaseMatchesCharge``). ``sel_i`` to ``ovc_credit_o`` went from -104.1 to +48.8 ps. The worst path is now ``alloc_i`` to ``ovc_free_o`` (-4.0 ps), four cells in 0.05 of the period.
- Label engine: each kept word has a near-stable flag, the lookahead words are picked before the route epoch compare, the stable test is registered with the count, and the far and flagged tests are tables over every epoch value built from the next words (``BankNearFlag``, ``AtDiameterKept``, ``BehindSetKept``, ``FarTableKept``). ``run_hold`` departs at 0.45 of the period, and the controller's layout meets ``run_hold_i`` at that arrival with 664.9 ps (WC) and 820.8 ps (BC) of setup slack. The worst paths are ``epoch_i`` to ``neighbor_word_o`` (-258.7 ps WC) and ``link_up_i`` to ``neighbor_word_o`` (-45.0 ps BC). A valid kept word does not always carry its bank's epoch (an alone router that adopts an epoch keeps old words in its active bank), so the per-port compare stays.
- VC allocator: the arbiters in matrix form, with each head's rows picked before the free mask, reached -27.9 ps at floorplan (from -367.8 from ``req_i``) with 29,069 cells against 11,566 after synthesis. Its layout failed in global routing with congestion at 40% utilization, so the change is kept on branch ``timing-vcalloc`` and is not in this version.
- Input port and local input: the worst paths run to ``sa_req_o`` (0.25 of the period) from ``epoch_i``, ``va_grant_i`` and ``st_grant_i`` (0.15), from a queue's front pointer through the 32-to-1 read of the front slot's control bits, and from the registered port state through each candidate's lookup. The local input also misses reset recovery by 35.5 ps at WC through the flow's chain of ten buffers on ``rst_ni``. A change that registers the front slot's control bits and each candidate's port flags is on branch ``timing-input``. It passes the input port bench, ``fv_drain`` and four mesh tests with identical logs, and is not laid out. From the gate delays of these layouts it is estimated, not measured, to leave about 190 to 210 ps at WC, on the paths from the inputs at 0.15.

The paths from inputs at 0.15 of the period and pins at 0.25 to outputs at 0.25 or 0.30 leave 94 to 187.5 ps, which a few gates and the port buffers already use. Closing them needs a change of the port budgets or of the pipeline.

Not yet done
============

- The local input has no testbench of its own. Its mutant row M38 is caught by a mesh test, and M37 is waived.
- Coverage is not run in CI.
- The layout (``make pnr``) passes for six units, and the VC allocator, the output port, the input port, the local input and the label engine miss timing (see Layout above).
