=============
Design review
=============

The plan was reviewed before design work by reviewers who had no part in it and saw only the requirements and the plan. Each finding below came with a concrete failing case. The plan was fixed as shown, and the table names the test or run that covers each fix. A second review of the plan added the cases S1 to S6. Test names are those of ``make test``. A row whose test does not exist yet says so.

First review
============

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - O1
     - Both classes leave through one local output register. A request waiting there for the NI blocks the responses behind it, and two NIs that wait on each other's responses deadlock.
     - serious
     - One valid and ready channel per class in each direction, a per-class eject queue, and allocation that checks each class's space.
     - ``o1_response_drain``. It is a known issue: its check asks for every response to be delivered during the hold, which is faster than the two flits per VC per credit loop that the shared pool guarantees.
   * - O2
     - Two request packets to one node take local VC0 and VC1, and their flits interleave on an interface that names only the class.
     - serious
     - One VC per class at the local port, held from head to tail.
     - ``o2_many_to_one``
   * - O3
     - The head of packet B enters a VC while packet A's flits are still queued and overwrites A's header register, so A is misrouted.
     - serious
     - A head is decoded and its header register loaded only at the front of its VC, with a bypass for an empty VC.
     - ``ip3d_x_queued_seed1``, ``ip3d_y_queued_seed2``, ``ip4d_w_queued_seed6``, ``o3_back_to_back``
   * - O4
     - A waiting head's age saturates, and its speculative request beats the body flits of the worm that holds the VC it waits for. Neither moves.
     - serious
     - Normal requests beat speculative ones in both arbiter stages, age orders requests only within a level, and a head speculates only when a free VC exists.
     - ``alloc3d_saturated_seed1``, ``alloc4d_saturated_seed1``, cycle watchdog in every mesh test
   * - O5
     - One VC streaming alone gets 26 slots against the 28-cycle credit loop, so 26/28 of the link rate.
     - minor
     - None. The buffer size and the reservation are fixed by the requirements, and the specification states the limit.
     - ``mesh_single_vc_stream`` measures 0.919 flits per cycle with back-to-back 17-flit packets, because the idle cycle before each queued head adds to the credit stall. It is listed as a known issue.
   * - L1
     - A head whose only candidate port went down waits for the next epoch, while the router waits for that head to drain before it runs the next epoch.
     - serious
     - Such heads are re-routed with the new labels as soon as they are stable and leave the drain count.
     - ``trigger_during_labeling`` (mesh) and ``make model``. The mesh test is a known issue: a head whose only candidate port went down during labeling was never re-routed, and its packet hung. ``fv_drain`` (``make formal``) proves for one input VC that such a head asks for a re-route in every draining cycle and gets it within the stated bound, given the re-route unit's answer time.
   * - L2
     - With link (1,0,0)-(2,0,0) down, a packet from (0,0,0) to (3,0,2) with zero y offset meets the cut in P0 dec, and its escape needs y- at the mesh edge. It is sunk though it never used the link.
     - serious
     - The network is chosen by position when the hd offset is zero, 4D P0 dec packets may always escape, and the hd hop into a node without an escape is not offered while the ld hop is usable. The remaining cases are enumerated.
     - ``route_compute_mesh_3d``, ``route_compute_mesh_4d``, ``route_enum_3d``, ``route_enum_4d``, and the link-down runs ``link_down_3d_interior``, ``_edge``, ``_corner`` and ``link_down_4d_*``. The residual failures of single faults remain (see the known issues).
   * - L3
     - An ordered packet waits at its last hop when the link behind it fails. Every router runs the new epoch and a later packet on the new path arrives first.
     - serious
     - Order is kept within an epoch. Across a change the router raises an epoch-change indication and holds ordered injection, and the NI waits for acknowledgements.
     - ``ordered_epoch_change`` (mesh), with the NI waiting for acknowledgements while the indication is high.
   * - L4
     - A single-flit packet sits in the output register when the link drops, or is on the wire when it dies, and neither end records it.
     - serious
     - A flit counts as sent only on the pins with the link up. The output port reports the packets sent in the last W cycles as unconfirmed.
     - ``link_down_every_flit`` (mesh), with a link drop at every flit position of single-flit and longer packets.
   * - L5
     - The far end's link comes up 8 cycles later, the single credit-init is lost, and the port never gets credits.
     - serious
     - Credit-init is absolute, repeated until the first flit, and taken only while waiting.
     - ``ip3d_y_link_seed4`` for the receiver, ``link_flap_skewed`` (mesh, a known issue) and ``label_3d_flap_skewed``, ``label_4d_flap_skewed`` for skewed edges at both ends.
   * - B1
     - Computing the next-hop route after the grant takes about 28 logic levels in stage 4.
     - serious
     - Next-hop routes for both candidates are computed during stage 3 and only selected in stage 4.
     - ``make synth``: worst setup slack +188 ps at the slow corner before placement.
   * - B2
     - Age-aware speculative allocation with pairwise age compares and counter updates in the grant cycle takes about 30 levels.
     - serious
     - Age becomes a priority mask in front of one round-robin arbiter, and counters update from the registered grant.
     - ``make synth``: the allocators are not on the worst paths.
   * - B3
     - A head injected at the local port took 5 cycles.
     - serious
     - The local input has no pin register, and the local route computation takes its place.
     - ``mesh_latency_3d``, ``mesh_latency_4d``
   * - B4
     - In the last plane's inc network the VC allocator and the speculative request could pick different ports, so half those heads took 5 cycles.
     - minor
     - The preferred candidate is chosen once at head decode.
     - ``mesh_latency_3d``, ``mesh_latency_4d``
   * - B5
     - The router is over 100,000 cells, past what places and routes whole.
     - minor
     - ``make pnr`` runs on reduced sizes or unit by unit.
     - Not yet set up (``make pnr``).

Second review
=============

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - S1
     - Two neighbors each hold a request for their own NI in the buffer of their shared link. The link bounces. Credits for the whole port come back only when the buffer is empty, so each side's response waits for the other side's request to leave, and both hang with the link up.
     - serious
     - Credit-init is given per VC and for the pool. A VC's reserved slots are initialized once its own old flits have left, and the pool once no VC holds more than two flits.
     - ``ip3d_y_link_seed4`` checks the per-VC and pool init bits. ``link_flap_skewed`` (mesh) bounces links with packets in the buffers and is a known issue.
   * - S2
     - Ordered packets already in flight when the epoch-change indication rises can be overtaken by a later packet on a new path, and the NI's wait for acknowledgements does not cover them.
     - serious
     - The NI numbers the ordered packets of each flow and restores their order at the destination. The specification states this as part of the NI contract.
     - ``ordered_epoch_change`` checks order with the NI waiting for acknowledgements. The NI model does not number ordered packets, so the overtaking of packets already in flight is not tested.
   * - S3
     - With link (0,3,0)-(0,3,1) down in the 4x4x4 mesh, packets from (0,3,0) and from (1..3,3,0) to (0,3,1) are in the last plane on the top row with zero y offset, and no deroute or escape exists. They are sunk for as long as the link is down.
     - serious
     - Still open. The case is in the residual-failure enumeration and in the known issues.
     - ``route_enum_3d``
   * - S4
     - A node whose buffers happen to be empty reports removal complete at once, while its neighbors still route worms through it.
     - serious
     - Removal completes only when every neighbor runs the removal epoch and holds no worm toward the node, W more cycles have passed, and the node holds no flit.
     - ``node_removal_mid_traffic`` (mesh) and ``label_3d_removal``. The quiet window was later replaced by the exact rule of Node removal, whose own review is below (N1 to N4).
   * - S5
     - A healthy destination that is unsafe in the packet's subnetwork looks, in the upstream's word, exactly like a dead one, so the packet is derouted into a dead end.
     - serious
     - The sideband word carries an alive mask beside the usable masks, and the hop into the destination uses it.
     - ``route_unsafe_destination_3d``
   * - S6
     - A head is read from the buffer and caught unsent in the output register when the link drops. Its slot and credit are already reused, so the packet cannot be re-routed.
     - serious
     - A slot is freed and its credit returned only after its flit has been sent onward. Rewinding the VC to the unsent head is part of the link-down work.
     - ``link_down_every_flit`` (mesh).

Review of the pool share and the fault path
===========================================

The sender's limit on each VC's share of the pool, and the specification's rules for epochs, link down, node removal, records and their registers, were given to one reviewer who had no part in them and saw only the specification and the requirements. The reviewer worked the cases by hand and checked the pool numbers with a search over every order in which VCs can take pool slots. Each row below came with a concrete case. The rules were changed in the specification as shown.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - P1
     - With four VCs streaming the shares settle at 6, 6, 5 and 5 pool slots, so 30 slots are in use, not 32, and the pool in use can reach 24 (three VCs at 16, 6 and 2), which the text said it could not.
     - minor
     - The table and the sentence were corrected. The rate of one flit per cycle still holds, because the 27-cycle loop needs 27 slots.
     - ``fv_output_port`` proves, unbounded on the 32-slot buffer, that no VC takes more than 16 pool slots and that the receiver is never overrun (``make formal``).
   * - P2
     - After a link bounce a VC holding five old flits behind a blocked head withholds the pool bit, so each VC of the other class has only its two reserved slots, four flits per loop for the class instead of the six promised.
     - minor
     - The specification states that the guarantee between the classes holds once the pool bit is taken, and what each VC gets before that.
     - ``link_flap_skewed`` (mesh).
   * - E1
     - The two ends of a link can see it fall up to 12 cycles apart. A single-flit packet sent after the receiver fell but before the sender did is lost outside the unconfirmed window, and a link that rises at one end before the far end has fallen delivers body flits with no head.
     - serious
     - The link contract bounds the fall skew at K = 12 cycles (``LinkSkew``) and forbids a rise before both ends have fallen. The unconfirmed window is ``LinkLatency + LinkSkew`` cycles.
     - ``link_flap_skewed``, ``link_down_3d_*`` and ``link_down_4d_*`` with skewed falls (mesh).
   * - E2
     - A router reset for three cycles comes back before its neighbor's link controller notices. The neighbor's body flits reach an empty buffer with no head and block that VC's credit-init for good.
     - serious
     - The link contract holds ``link_up_i`` low at both ends of every link of a router in reset, rising only after the reset has ended.
     - ``label_3d_router_reset`` resets one router of the label engine bench twice. No mesh test resets one router alone yet.
   * - E3
     - A router without an epoch sends no word, so a mesh leaving reset together never starts an epoch and no local port ever takes a head.
     - serious
     - A router that has received no word for ``2 * RefreshPeriod`` cycles with a link up starts epoch 0 and labels it with its neighbors.
     - Every mesh test starts from reset. ``label_3d_*`` and ``label_4d_*`` check the join.
   * - E4
     - A router reset alone while the mesh moves on runs epoch 0 alone, and its neighbors are at 8 when the links return. Neither epoch is newer than the other, and ``epoch_change_o`` stays high across the mesh.
     - serious
     - A router whose links are all down marks its epoch as alone, and adopts the epoch of the first word it receives afterwards whatever the serial comparison says.
     - ``label_3d_node_fault`` and ``label_4d_node_fault`` cut a node off and bring it back.
   * - E5
     - A neighbor sends a head routed in its draining phase ahead of one routed while it was still labeling, so the old head is not at the front of its VC. Counting only the oldest heads lets the router run the new epoch while an old-epoch head is held.
     - serious
     - Every held head has its own old bit, set when it is written with an older epoch and for every held head when ``target`` changes.
     - ``trigger_during_drain`` (mesh).
   * - E6
     - A truncated packet that is then sunk or cut drops its poisoned tail, and the VC's credit-init waited for that tail to be sent, so the VC never came back on that link.
     - serious
     - Credit-init waits until the poisoned tail has left the VC, sent or dropped.
     - ``link_down_every_flit`` (mesh).
   * - E7
     - Records from three ports with the queue one short of full left the drop count and the same-cycle epoch-change record undefined.
     - minor
     - The controller takes one record per cycle, entering or dropping it, and the rest stay offered. The epoch-change record takes its cycle alone.
     - ``reconfig_record_queue`` (label engine bench), ``regs_3d_events_seed1``.
   * - E8
     - An ``OVERRIDE`` write and a link change in one cycle, and a ``REMOVAL`` clear in the cycle the removal completes, had no stated outcome.
     - minor
     - Triggers in one cycle start one epoch. A clear in the cycle of completion wins, so ``REMOVED`` is not set.
     - ``regs_3d_events_seed1``; the removal case is not yet tested.

The reviewer also recomputed the 28-cycle credit loop (27 for a body flit), the per-VC rates with one, two and three VCs streaming, the 16 and 22 slots held by one and two blocked VCs, the stream of a 17-flit packet on an idle mesh, credit-init with link-up edges 12 cycles apart, the re-route of a head whose only port went down while labeling (finding L1), a head caught unsent in the output register, and the register offsets of both builds, and found them sound. Node removal with a neighbor whose allocated head has not yet left was not shown to fail and not shown sound, because the specification bounds no arbitration delay at the neighbor.

Review of the link-down revisions
=================================

A single-flit packet now stays in its VC until the cycle that confirms its send, an unsent tail is cut with a record pushed by the input port, the output port keeps its sent tails in one slot per cycle of the unconfirmed window and holds the port until their records are taken, a live port without a word of the route epoch gives the route computation the last word received, and the record queue holds 32 entries. One reviewer with no part in these rules and only the specification and the requirements worked cases through them by hand. No simulation or model was run for the review.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - E9
     - A head read in cycle ``t`` is not sent, and its tail is read in ``t + 1`` and not sent either. As written, the tail rule cuts the packet while the head rule sends it again, so the worm is sent without a tail or is reported although delivered.
     - serious
     - The tail rule applies only when the head was sent before the tail was read. A tail read right after an unsent head is read again and records nothing. The design already voided that read.
     - ``link_down_every_flit`` (mesh)
   * - E10
     - A link repaired with skewed rises: the neighbor starts a new epoch from scratch and its first words show a node as usable that is unsafe once labeling settles. The upstream router, with no word of its route epoch from the neighbor, routes on that last word, and the packet is sunk two hops on without having used a failed link.
     - serious
     - Lookahead routes read only final labels. The word given for a port is the kept word of the route epoch when it shows a stability count at the diameter or the router is draining, and otherwise the last word since the link came up that showed one or was given so. A port is in use from its first such word until its link goes down, because an input VC cuts a worm whose port leaves use. The rule also covers kept words of the route epoch, since a neighbor that rejoins can label that epoch from scratch. A candidate whose port was not in use in the cycle its next-hop route was computed also counts as down, which closes the related stale route of ``link_flap_skewed``.
     - ``link_flap_skewed`` (mesh). Before the routing rules it failed at cycle 3478 on a next-hop route made from the zero word of a link that fell in the cycle after the head's decode, and with this change it passed there too. ``ip3d_x_unused_port_seed1``, ``ip3d_y_unused_port_seed2`` and ``ip4d_w_unused_port_seed3`` (input port bench) decode heads while their candidate ports are out of use with a zero lookahead word, as the label engine gives them while the neighbor's labels are not yet stable, and bring the ports into use 1 to 20 cycles later with a stable word. Each head must make no VC request before that and must leave with the next-hop route of the stable word. The choice of the lookahead word itself is made in the label engine and is not driven by these tests.
   * - E11
     - The specification did not say whether the 22 slots keep turning during the hold, nor whether a slot empties when its record is taken, so records could vanish or be reported twice after a second drop.
     - serious
     - The window stops from the drop until the last record is taken, and a taken record empties its slot. The design already behaved so.
     - ``out3d_cut_seed5`` and ``out4d_cut_seed15`` (output port bench)
   * - E12
     - Three output ports fall a few cycles apart while one input port has tails of six packets caught unsent. Its four-entry queue of cut records fills before the controller serves it.
     - minor
     - While two or more cut records wait in the queue, the port's VCs that hold an output VC make no switch request. A tail is queued two cycles after its request and the port reads one flit per cycle, so the queue always has room and no record is lost. The stall ends after at most four of the port's records are taken (review row H5).
     - Assertions on every input port in every test that has one (the queue never overflows, and only heads request while the guard is up). ``ip3d_x_cut_queue_seed1``, ``ip3d_y_cut_queue_seed2`` and ``ip4d_w_cut_queue_seed3`` (input port bench) catch the tails of up to three packets unsent, each on its own output port, while the controller takes no record, so two or three cut records wait. In ``ip3d_x_cut_queue_seed1`` and ``ip3d_y_cut_queue_seed2`` every one of the 120 cut records of each test was offered with its fields and none was lost, and at most three waited at once. A VC that holds an output VC still requested the switch 30 and 13 times while two records waited, counting the one on offer, and never while two waited behind it. The port counts only the records behind the one on offer, whose four places are the queue, which keeps the arithmetic above. Fault records now says so, and the bench counts the same way. With that count the scenario never has a worm to hold back while the guard is up, so the tests fail their own reach check and stay known issues until the scenario is extended.
   * - E13
     - The end of the hold is given as about 22 times the number of record sources, which a test cannot check because epoch-change records and the rotation rule are not counted.
     - minor
     - Restated in cycles. The port offers its first record two cycles after the drop and each further one in the cycle after a take, and it is free again in the cycle after the last take. The controller takes an offered record within ``S`` cycles that run no epoch (13 sources in 3D, 17 in 4D). The hold therefore ends by ``d + 2 + k * S + e``.
     - ``out3d_hold_seed8`` and ``out4d_hold_seed16`` (output port bench, every record taken at the end of a full round, end of hold checked to the cycle), port assertions on the offer sequence, and a router assertion on the round in every mesh test
   * - E14
     - A head whose preferred port is held after a drop and whose other candidate is idle waits for the hold to end, up to about 290 cycles, because selection moves only when the preferred output VC is held by another packet.
     - minor
     - A held port stays up but its output VCs are not free, and selection moves whenever the preferred output VC is not free. Counting the port as down was rejected, because a head whose only port is held would then be re-routed to the same route again and again until the hold ended. Such a head now keeps its route and is allocated when the hold ends. The design already behaved so, and only the specification changed.
     - ``out3d_hold_seed8`` and ``out4d_hold_seed16`` check that a held port offers no VC and no credit with its link up again. A router assertion in every mesh test checks that when a head's preferred output VC is not free and its other one is, the other one is allocated in that cycle, to this head or to another. ``ip3d_x_held_port_seed1``, ``ip3d_y_held_port_seed2`` and ``ip4d_x_held_port_seed3`` (input port bench) hold one candidate's port (not free, no credit, link up): a head with a free other candidate leaves on it with the route it carried, an equal head moves its preference to the free candidate from its second request, and a head whose only candidate is held keeps requesting it until the hold ends. ``ip3d_x_held_port_seed1`` and ``ip3d_y_held_port_seed2`` pass. ``ip4d_x_held_port_seed3`` has not been run yet.
   * - E15
     - A tail read in the cycle before its link drops is not sent, and the text freed a slot only after its flit was sent onward, which would leak one credit upstream.
     - minor
     - A body or tail flit caught unsent frees its slot and returns its credit as if sent. The design already did so.
     - ``link_down_every_flit`` (mesh)

The reviewer also found sound: the record queue full during the hold (records are still taken, so the hold ends), an old-epoch head behind a held port (it drains within about 290 cycles in 3D and 380 in 4D), the head queued behind a single-flit packet at a drop, one cut record for a packet with its head sent and several flits unsent, a head decoded while its candidate port was down (re-routed in the first draining cycle), and the reset of one router while its neighbor holds the port to it.

Review of the single-fault routing rules
========================================

The top row detour, the face rule, the deroute turn at the ld = 0 face, the 4D hold, the dead-end term of the usable bits and the selection rule for failing next hops were given to one reviewer with no part in them and only the specification and the requirements. The reviewer wrote a small enumerator from the specification's text, checked it against the specification's count of failing two-node sets, and walked every case below by hand.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - R5
     - 3x3x3x3, link (1,1,1,1)-(2,1,1,1) dead. A packet held at (1,2,1,1) after escape E1 and an x- hop on VC0 is re-routed there. The re-route starts from the route computed for (1,2,1,1), which is already P1 inc, so the hold is lost and the packet takes y- on VC0. With three other packets of the same fault set this closes the cycle x VC0, y- VC0, x VC1, y+ VC0. With re-routes counted, 18 of the 297 single-fault sets of the 4D mesh give a cycle.
     - serious
     - The hold is keyed on the arrival at ``c`` (an x port on VC0), so a re-route keeps it. The arrival VC becomes an input of the route function. By the reviewer's enumerator this leaves no cycle in any single-fault set, any pair of dead links in one plane instance, or any pair of adjacent faulty nodes.
     - ``route_enum_4d``, ``route_enum_4d_nodes`` and ``route_enum_4d_transition_reroutes`` with re-routes counted, ``route_compute_mesh_4d`` with both arrival VCs
   * - R6
     - 4x4x4, node (2,2,2) faulty. A packet for it reaches (1,1,2) with ``suspect`` set, and its only next hop computes a failure. The selection rule drops that candidate and re-routes the head, which gives the same route again, so the head neither moves nor is sunk and holds its VC for good.
     - serious
     - The drop applies only outside idle and to a head not yet re-routed at this router. Such a head is forwarded, and the next router sinks it.
     - ``two_adjacent_nodes`` and ``fault_edge_corner`` (mesh), whose hop monitor accepts a failure route only from a router that was draining or idle since the head arrived
   * - R7
     - A fault sets ``suspect``, the fault is repaired, and a second single fault then makes the head wait and be re-routed with the old ``suspect``, which turns a reachable destination into a failure.
     - minor
     - A head re-routed under a newer epoch than its own has ``suspect`` cleared first.
     - ``ip3d_x_reroute_suspect_seed1``, ``ip3d_y_reroute_suspect_seed2``, ``ip4d_w_reroute_suspect_seed3`` and ``ip4d_x_reroute_suspect_seed8`` (input port bench), where the kept ``suspect`` would change the route in every round and fail it in 23 to 42 of them

The reviewer also found sound: no cycle in any single-fault set of the 4x4x4 mesh with re-routes counted, the shared y VC0 in 4D apart from R5, the ld channels of a last-plane row turning back only at the ld = 0 face, the detour and its return running only from an earlier plane to a later one, the top row detour at a corner with a dead z link, and that labels cannot oscillate within an epoch because the dead-end term feeds no label. The route enumeration with re-routes under changed labels, a dead link together with a faulty node in one plane, and the counts of detour pairs and paths were not checked by the reviewer.

Review of the lookahead word, the held port and the cut-record queue
=====================================================================

The settlements of E10, E12, E13 and E14 were given, while the two designers were still writing them, to one reviewer who had no part in them and saw only the specification as changed and the requirements. The reviewer worked the cases by hand and checked the queue arithmetic of E12 and the hold bound of E13 with a small script of its own over random and adversarial orders of record takes. No simulation or model of the design was run for the review.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - H1
     - On the 4x4x4 mesh, x+ of (1,1,1) is held after a drop with many records and comes back up. A head of the link-up epoch is decoded while x+ is not yet in use, so its candidate counts as down under Sideband and its next-hop route was made from a zero word. As first written, a head on a held port was never re-routed, so once the router ran the epoch and was idle the head could leave on that failure route and be sunk at the next router.
     - serious
     - The per-head rule takes precedence. A held port counts as up only for a candidate that does not count as down for its head, and such a head is re-routed as any other. The design already behaved so, because a candidate's state includes the per-head bit.
     - None that makes the case. The input VC's candidate state is covered by ``link_flap_skewed`` and the input port bench.
   * - H2
     - A held port whose link stays down counted as up, so an old head waiting on it kept requesting a dead port and the epoch run waited for the hold.
     - minor
     - A held port whose link is down counts as down, so the head is re-routed in draining as before. The design already behaved so.
     - ``link_down_3d_*`` and ``link_down_4d_*`` (mesh)
   * - H3
     - The definition of a free output VC ignored whether the port is in use, so after a short bounce a head could wait about one labeling time for a port it cannot use while its other candidate is idle.
     - minor
     - A free output VC also needs its port in use. The design already behaved so, because a waiting head does not request a candidate whose port is not in use.
     - None that makes the case.
   * - H4
     - The text said a head on a held port is allocated once the hold ends, which is not a bound once the port must also come into use and take its credit-init.
     - minor
     - The head can be allocated once the hold has ended, the port is in use and the VC's credit-init has been taken.
     - Text only.
   * - H5
     - A truncation record on offer while four tails are caught unsent in four cycles in a row keeps the E12 guard up until four records are taken, not three.
     - minor
     - The bound states four records. The queue never holds more than four, so no record is lost.
     - The reviewer's script. The assertions on the queue in every test.
   * - H6
     - The first rule for the lookahead word accepts any kept word of the route epoch while the router drains. A neighbor that restarts the same epoch from scratch without a label change leaves the draining router routing on that neighbor's from-scratch masks, and a word taken in draining stays latched after the router returns to labeling.
     - minor
     - Closed. In draining a kept word of the route epoch is taken only with a count of at least the diameter minus one, and a round that ends with a count below the diameter returns the router to labeling.
     - ``label_3d_drain_restart`` and ``label_4d_drain_restart`` (label bench). A corner router restarts its target epoch while its neighbor drains, and the bench checks every cycle that no lookahead word in use has a count below the diameter minus one. Before the change the 3D test failed on the restarted word.

The reviewer also found sound: the lookahead word never drops while the link is up, a port cannot stay out of use for good, the new rule does not keep an epoch from completing, E14 adds no re-route, so a head is still re-routed at most once per router for a failing next hop, the cut-record queue peaks at exactly four entries with no deadlock against the controller's queue or the hold, and the hold bound of E13 is exact (``d + 288`` in 3D and ``d + 376`` in 4D with 22 records). Not checked: the stability claim beyond the protocol model's scope, the reset of one router during a hold, ordered packets across a bounce, and node removal against a held port. The reviewer noted that node removal can report completion while an output port still holds records that have not reached the queue.

Epochs of parts that join
=========================

The cases below were found while the epoch rules were revised for parts of the mesh that join. They were not given to a separate reviewer.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - J1
     - The mesh is cut in two by link failures, the two parts run different numbers of epochs, and a link between them comes up when they are exactly eight epochs apart. Neither epoch is newer than the other, so neither part starts the other's epoch and the routers at the seam wait for each other's words without end.
     - serious
     - Epochs are ordered for the join by a rule under which exactly one of two different epochs wins, the top bit deciding at distance eight. A router in idle that hears a winning epoch eight or more after its own steps one epoch forward, and then starts the winning epoch by the serial rule (Joining parts).
     - ``label_3d_join_8`` and ``label_4d_join_8`` (label bench), the join runs of ``sr_epoch_messages``.
   * - J2
     - The same cut with the parts nine epochs apart. After the link rise the part that is seven epochs ahead by the serial rule labels its next epoch, which lies eight after the other part's ``active``. The other part ignored that word, kept waiting in its own rounds for a word of its target epoch from across the seam, and never ran.
     - serious
     - A port whose last word is far is left out of the rounds and of the lowest neighbor count, so the losing router runs its target epoch and then starts the winning one.
     - ``label_3d_join_9`` and ``label_4d_join_9`` (label bench), the join runs of ``sr_epoch_messages``.

Review of the far face rules
============================

The rules that route traffic for the far ld face of the last plane (the far face run, the extended top row detour, the far top corner guard and the turn at the far face in row ``top - 2`` of the inc network) were written as a self-contained note and given to one reviewer who had no part in them. The reviewer read the note, the specification's Routing section, the reference model and the enumeration bench, and ran copies of the model with new modes: a dependency graph of the whole superset over every usable mask an epoch, a stale word or a re-route can present, at 20 extents; every interleaving of the old and the new routing function for each single fault, with re-routes anywhere; and the existing modes at 11 small extents. The RTL was not read. This review replaces the finding of the routing review that the ld channels of a last-plane row turn back only at the ld = 0 face.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - F1
     - On a 4x2x4 mesh (``extent[y] = 1``) a packet from (0,0,0) for the far top corner (0,1,3) steps onto the far face at (0,0,3) and carries y+. The link (0,0,3)-(0,1,3) fails. The far face turn exists only in row ``top - 2``, which this mesh lacks, so the packet has no candidate and is sunk. The specification said that no packet under way is lost, with no condition on the extents.
     - minor
     - The residual is stated with its counts (4 packet states on 4x2x4, 9 on 3x3x2x3) under Residual failures.
     - The reviewer's runs of the model at small extents. No test in the suite runs these extents.

The reviewer also found sound: the superset's dependency graph is acyclic at every extent tried, including extents of 0, 1 and 2 along hd or ld, and a copy with the turn at both faces in every row gives a cycle at once, so the check can fail; no packet under way is lost and no cycle appears in any interleaving of the old and new functions for a single fault on the 4x4x4 and 3x3x3x3 meshes, ordered packets included; the guard at an hd offset of at most two never leaves a packet without a candidate on a fault-free mesh. Not checked: the RTL against the model (the route computation tests do that), epoch mixes with two faults, and ``alive`` masks other than all ones and all zeros.

Review of the epoch join
========================

The join rule of Joining parts (J1 and J2) and the close of H6 were given, after their RTL was written, to one reviewer who had no part in them. The reviewer read the requirements, the architecture notes and the changed specification, ran the message model as it stands, and ran copies of it with the reviewer's own encoding of the rules for a ring of parts, the seven-ahead restart and a second fault during a join. The RTL was not read. K2 to K5 were then fixed as shown below, and K1 is open.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - K1
     - On a 2x2x3 mesh with every x and y link down, four columns run epochs 14, 2, 6 and 10, and the z = 0 seam links of the ring rise in one cycle. Each seam router starts the neighbor epoch four newer, giving targets 3, 7, 15 and 11. Each router then sees one neighbor as far and leaves it out, and waits in its rounds for the other, around the ring. No router runs again. The order that decides a join is total but not transitive, so three or more parts that meet in a cycle can wait on each other for good.
     - serious
     - Open. A cycle of parts needs an order of parts that does not wrap. A candidate rule uses the two reserved bits 62 and 63 of the sideband word as flags, flooded through the kept words of the target epoch: the sender's part labels with a far port, and it waits on a port whose word its target beats. A port whose word shows both flags, is beaten by the target and is numerically larger than it is left out of the rounds like a far port. In a copy of the message model with rings of four parts (epochs 14, 2, 6, 10 and three other sets) and every earlier run, it gave 64,391 states and no error, against a hang without it. It has had no review and is not in the specification or the RTL.
     - ``label_3d_join_ring`` (xfail): four quarters of the 4x4x4 mesh, four epochs apart around the ring, joined in one cycle. The project's message model has no ring run.
   * - K2
     - Parts at epochs 8 and 0 join. The winning seam router keeps routing into the losing router with that router's stable epoch-1 word and tags the heads 8. The losing router starts epoch 3 for a fault of its own. At its input 8 is newer than its target, so the heads do not count as old, and it runs 3 with them queued, honoring routes made from older labels.
     - serious
     - A received word older than the route epoch is never taken as a lookahead word (Sideband), so a head never carries an epoch newer than the labels its route was made from. The winning seam port stays out of use until the losing part has caught up (Joining parts).
     - Bench check "lookahead older than route" in every label test, which the join tests reach. Assertion ``LookaheadNotOlder``. The message model does not model lookahead words.
   * - K3
     - After a join at distance nine the losing part runs its target and starts the winning epoch, which is seven ahead. A link fails at two routers that are seven ahead, and both restart that epoch without a new number. Routers that already ran it keep labels that the fault has made wrong.
     - serious
     - A trigger while ``target`` is seven ahead is held until the run and then starts ``target + 1``. The held change still reaches the labels of the target, so an idle router also starts an epoch when a word of its active epoch differs from the one it ran with (Epoch phases, the rule of K5).
     - Message model join run with the link from (0,0,0) to (1,0,0) failing at seven ahead: no error. Copies with the restart under the same number, or with the held trigger but no relabel, fail with "neighbor labels changed in an epoch already run". ``label_3d_restart_seven_ahead``, ``label_3d_drain_restart`` (now checks the held trigger), assertions ``TriggerHeldAtSeven``, ``DeferredStartsAfterRun`` and ``NoRestartUnderSameNumber``.
   * - K4
     - A router whose every live neighbor is far has no rule for the end of a round, and the model checks rounds only when a word arrives, so the router never ends one.
     - minor
     - Such a router ends a round every cycle, in the specification (Sideband, Joining parts) and the model. The RTL already left far ports out of the round.
     - Message model join run above, where (0,0,0) keeps only the far seam link: no error. A copy without the rule fails with "labels after the join differ from the PN fixpoint". ``label_3d_small_all_far`` and ``label_3d_all_far`` (label bench): a seam router keeps only its seam link and must run the epoch it labels while that link's last word is far, then start the far epoch or step toward it. The test first expected the run of ``active + 1`` and failed. That check was wrong. The first word across the seam is the winning part's idle epoch, seven ahead, which the router starts (Sideband, Epoch phases), so it labels that epoch with a far word on its only live port and runs it. The RTL already did so.
   * - K5
     - A trigger moves the winning part's epoch past the wrap during a join, so the losing part's epoch wins after it has run it with the seam neighbor counted as safe. The stepping labels are then not always replaced by a later labeling.
     - minor
     - An idle router starts ``active + 1`` when a neighbor word of the active epoch differs from the kept word it ran with, a port without one counting as safe (Epoch phases).
     - Assertions ``RelabelOnlyFromIdle`` and ``RelabelOffersStep``. The relabel is run in the message model's join run with a fault. A trigger in the winning part during a join is run neither in the model nor on the bench.

The reviewer also found sound: exactly one of two different epochs wins at every distance, across the wrap included; no two seam routers wait on each other or both start each other's epoch in a join of two parts; every start is newer than the target it replaces, so epochs never go backward at a router with a live link; a losing router runs at most two extra epochs in a clean join of two parts; local triggers in one cycle merge; and the H6 fix can neither stall routing nor let a restarted word become a lookahead word. Not checked: the 3,000-cycle bound in numbers, a router reset during a join, the epoch-change indication and ``settled`` across joins, ordered flows, the 4D build and the pipeline model.

Review of the epoch join fixes
==============================

The fixes of K2, K3 and K5 and the rule of K4 were given to one reviewer who had no part in them, with the requirements, the architecture notes and the specification. The RTL was not read. The reviewer ran the message model as it stands (57,895 states, no error) and a copy with two more join runs, one where the link that failed during the join comes back while one of its ends is seven ahead and one where a node of the losing part is removed while it is seven ahead (28,195 states, no error). A deliberate test bug in that copy, the held start dropped at the run, fails the removal run with "labels after the join differ from the PN fixpoint".

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - Q1
     - ``label_3d_all_far`` waits for a stepping epoch that the specification does not require. Two halves of the 4x4x4 mesh nine apart join while (1,0,0) loses its other links. If the first word of (2,0,0) on the new link carries its idle epoch 1, seven newer than the target 11 of (1,0,0), that router starts 1 at once, then sees 2 as far, runs 1 and starts 2, and never runs 11. Both orders end in one agreed epoch.
     - minor
     - The bench now checks that the router runs the epoch it labels while its only live port is far, that its target does not move before that run, and that it next starts the far epoch when newer and ``active + 1`` otherwise. A word on ``sideband_o`` describes the sender in the cycle before (Sideband).
     - ``label_3d_small_all_far`` and ``label_3d_all_far`` pass with the new check.
   * - Q2
     - A far word can arise without a join. Router P drains ``a + 1`` held by an old head while its neighbor Q runs it, six triggers take both targets to ``a + 7``, and a link of Q falls, so Q starts ``a + 8``, which P sees as far. P runs ``a + 7`` with Q counted as safe. With (2,2,1), (3,1,1) and (1,2,1) faulty in the 4x4x4 mesh, P = (1,1,1) then advertises its x+ bit in xy+ although P and Q are unsafe there, and until ``a + 8`` drains packets of xy+ can be routed into the dead end and sunk.
     - minor
     - Open. Joining parts should state the case and the labels that are then run, and the message model needs a run that reaches seven ahead without a join.
     - None.

The reviewer found sound: a held trigger followed by the same link coming back under the same target, no endless relabel between idle neighbors, the seam port coming back into use after a join, a removal during a held trigger, and the K4 rule. Not checked: the RTL, the 4D build, lookahead words in any model, the 3,000-cycle bound, a router reset during a join, and rings of parts (K1).

Review of exact node removal
============================

The completion rule of Node removal and the ``toward`` bit of Sideband were given, before their RTL was merged, to one reviewer who had no part in them, with the requirements, the architecture notes and the specification. The RTL was not read, and every case was worked by hand, because the message model carries no head routes and no ``toward`` bit.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - N1
     - Node (1,1,1) of the 4x4x4 mesh is removed. At its x- neighbor a head with a route of an older epoch has x+ toward the node and y+ as candidates. x+ is held, so the head is allocated on y+ and waits for a credit. The drain lets the neighbor run the removal epoch, the other worm on x+ ends, ``toward`` falls and the node completes. A few cycles later the y+ link falls, the unsent head waits again, prefers its other candidate and is allocated toward the node, which takes the packet after completion.
     - serious
     - A head that returns to waiting with an epoch older than ``active``, after its port went down whether or not it was read, is re-routed from the router's own word as at decode (Heads and epochs).
     - ``ip3d_x_retreat_epoch_seed1``, ``ip3d_y_retreat_epoch_seed2``, ``ip4d_w_retreat_epoch_seed3``, ``ip4d_x_retreat_epoch_seed4`` (input port bench), ``removal_fallback_3d`` and ``removal_fallback_4d`` (mesh), assertions ``StaleReturnReroutes`` and ``TowardStaysClear``.
   * - N2
     - A node being removed loses its last live link while a worm leaves on it. With no live link it ends a round every cycle and can complete about seven cycles after the fall on a 2x2x2 mesh, while a body flit of the cut worm reaches the neighbor two cycles later. The packet is cut and reported, so nothing is lost without a record. By the same hand count the 4x4x4 and 3x3x3x3 meshes complete a cycle or two after the flit arrives.
     - minor
     - Open. The output port could count as in use for ``LinkLatency`` cycles after a fall, or the claim could be limited to meshes whose diameter covers the wire.
     - None.
   * - N3
     - ``REMOVAL`` bit 0 is written in the first cycle after reset, before the router has an epoch. The specification does not say whether that change is held. If it is dropped, the router runs its adopted epoch without ``removal`` and the removal never completes.
     - minor
     - Fault control states the outcome: a change of the command before the router has an epoch is no trigger, and the epoch the router joins is started with it, so the router advertises removal in that epoch and completes the removal. The RTL already behaved so.
     - None. No test writes ``REMOVAL`` before the router has an epoch.
   * - N4
     - After completion a link falls elsewhere. The node runs the new epoch and pushes an epoch-change record, while the rule says that no record of the node is still to come.
     - minor
     - Node removal now states the claim for packet records only.
     - None needed.

The reviewer found sound: an allocation made before the neighbor's run is shown in ``toward``, the records waiting in a port and the cut record of an unsent tail, no hang when a neighbor's link falls or a neighbor is removed as well, and a link that comes up after completion. Not checked: the RTL, the 4D build, a sideband latency above ``LinkLatency``, a link up at one end only for longer than the skew, the epoch-change indication and ordered flows during a removal.

Review of the behind flag
=========================

A router held seven epochs ahead of its active one could stay in draining for good: its run waited on an old-epoch head queued behind a head for a port whose link had fallen and risen, the port came into use only once the neighbor advertised stable labels, and the neighbor waited in its rounds for the router's word of an epoch eight or more after the router's active one, which the router could not start before its run. The rule of Joining parts that breaks this wait (sideband bit 62 ``behind``, and the neighbor that leaves a flagged router out of its rounds) was given, with its specification text and message model but before its RTL, to one reviewer who had no part in it. The reviewer read the requirements, the architecture notes, the specification and the models, ran the message model and copies of it, and did not read the RTL. The rule was then changed as shown.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - B1
     - A router A leaves its flagged neighbor R out and runs the newer epoch, still routing into R from R's older lookahead word but tagging the heads with its own route epoch. R honors such a head after its own run, so a removed node next to R can take a packet after completion, and a head can be routed into a dead end.
     - serious
     - A forwarded head carries the epoch of the lookahead word its route was made from, a candidate toward a neighbor dead in the route epoch counts as down, and a router does not run while it leaves a flagged neighbor out, or before a round has counted it again (rows E1 and G of the review below). The first form of this fix held the drain instead, which row E1 shows can hang.
     - Assertion ``BehindHoldsRun``. ``label_3d_far_neighbor_drain``, ``label_4d_far_neighbor_drain``.
   * - B2
     - Parts exactly eight epochs apart join with traffic across the seam. The losing seam router's target is then eight before the winning epoch, so the winning words are never newer than its route epoch and never become lookahead words. A head for the seam port ahead of an old-epoch head holds its run for good.
     - serious
     - Outside idle a far word exactly eight epochs after ``target`` starts ``target + 1`` (the step of Joining parts). Where ``target`` is already seven after ``active`` and cannot step, the far neighbor's stable words are lookahead words (review below).
     - ``label_3d_join_8_drain``, ``label_4d_join_8_drain``, the message model's join run with the seam router's drain held. ``seven_ahead_far_3d`` and ``seven_ahead_far_4d`` for the router that cannot step.
   * - B3
     - Every neighbor that leaves a flagged router out counts it as safe. With three faulty nodes around it, packets are routed through it into a dead end and sunk until it runs and the neighbors relabel, which can take as long as its drain is held.
     - minor
     - A flagged neighbor that is left out counts as unsafe in every subnetwork until its word of the target is kept (Joining parts). Far neighbors still count as safe (row Q2).
     - None. No test compares the labels shown while a flagged neighbor is left out with a reference.
   * - B4
     - The model's seven-ahead run leaves the flag set in idle, and a flag on every left-out port, undetected, and switches the label checks off before the settle point.
     - minor
     - A seven-ahead start with the rest five epochs after the target and a join run with the drain held were added. Head routes and lookahead words are still not modeled.
     - ``make model``: 69,612 states, no error. Copies without the flag, the step or the drain hold each fail.
   * - B5
     - The rule was in the specification and the package only.
     - minor
     - Built in the label engine with the assertions above.
     - The label bench and mesh tests above, ``far_epoch_drain_3d`` and ``far_epoch_drain_4d``.

The reviewer also found sound: the flag needs an eight-epoch spread, so a single link fault, a link flap, two adjacent faults and a plain removal never set it; two joining parts do not livelock. Not checked: the RTL, the 4D build, the 3,000-cycle bound in numbers and the ring of parts (K1).

Review of the step and the drain hold
=====================================

The step of row B2 and the drain hold of row B1 were written after the review above started, so they were given, after their RTL was written and before merge, to a second reviewer with no part in them. The reviewer read the documents and the label bench, worked every case by hand and read neither the RTL nor ran a model.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - C1
     - A seam router whose only live neighbor is far runs the epoch it labeled, and in its first idle cycles two newer neighbor epochs pass on that port. The specification does not state from which cycle a received word counts for a start, for far and for the step, so the epoch it must start next is not defined, and ``label_3d_all_far`` expects the later word.
     - minor
     - Epoch phases states from which cycle a word on ``sideband_i`` counts for a start, far, the step and the relabel, and the bench compares with the word of that cycle.
     - ``label_3d_all_far``.
   * - C2
     - In a join nine epochs apart each end's first word after the rise is its idle word from before its own trigger, so the step also makes the winning end step, and the losing part can take the winning part's idle word and label it seven ahead, which is the precondition of the open form of B2. The two ends do not step each other without end.
     - minor
     - Open. Far and the step could be judged only after the first word following a rise, and Joining parts should no longer say that both ends keep the distance.
     - None yet.
   * - C3
     - The node being removed is itself flagged, held seven ahead. Its neighbor A leaves it out, does not drain, and still shows stable labels with the node alive. A router M one hop further runs the newer epoch from those words and routes a packet for the node into A with that epoch. The node later runs and completes, A runs the same epoch, and the packet, decoded at A with a current epoch, is not re-routed and enters the node after completion.
     - serious
     - A candidate whose neighbor is dead in the router's own word of the route epoch counts as down, whatever the head carries, and a far or flagged neighbor being removed counts as faulty (rows D1 and E2 below).
     - ``removal_flagged_3d``, ``removal_flagged_4d``.

The reviewer also found sound: the step keeps ``target`` within seven of ``active`` and never makes two ends step each other back; no new permanent drain hold except in the ring of parts (K1) and the open form of B2; a flagged neighbor counted as unsafe is not disabled, since ``alive`` stays set. Not checked: the RTL, the 4D build, any model run, joins over several links, a reset during a join, and ``settled`` and the epoch-change indication under the hold.

Review of the head epoch tag and far lookahead words
====================================================

A router whose target is seven epochs ahead cannot step, and its drain can wait on a head whose only port leads to a neighbor that labels an epoch exactly eight after that target (Joining parts). We proposed two rules to break that wait. First, a forwarded head carries the epoch of the lookahead word its route was made from, not ``route``. Second, a stable far word becomes a lookahead word. One reviewer with no part in the proposal read the specification and the earlier rows, worked the cases by hand, and read neither RTL nor model. The message model of the proposal (a copy of ``sr_epoch_messages`` with both rules and a run with the rest of the mesh six epochs after the held router's target) passed with 73,264 states, and without the far word the new run failed at its 200-cycle bound. With the far word but without the tag, a held head reached its receiver eight epochs before that receiver's target.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - D1
     - The tag does not close C3. A neighbor that leaves a flagged node being removed out shows stable labels with the node alive, a router one hop further routes a packet for the node with that epoch, and once the node catches up the neighbor relabels and runs the same epoch with the node faulty. The head's epoch is not older than ``active``, so it is honored and enters the node after completion.
     - serious
     - A candidate whose port has its bit clear in the router's own ``alive`` mask of the route epoch counts as down for the head, so the head is re-routed from the router's own word (Heads and epochs). Reviewed below.
     - ``removal_flagged_3d``, ``removal_flagged_4d``, ``ip3d_x_dead_neighbor_seed1`` and the other ``dead_neighbor`` input-port tests.
   * - D2
     - A head tagged from a far word is allocated and waits unsent while its receiver's eject is held. Its sender runs on, the far router counts it again and runs eight more epochs, and the head then arrives exactly eight epochs before the receiver's ``active``, which serial arithmetic cannot order. Under the present rule the same head would be sixteen behind and look current, so the gap exists today.
     - minor
     - The specification states the limit (Heads and epochs), and the README lists it. With heads judged by equality (row H2 below) the limit is sixteen epochs.
     - None.
   * - D3
     - In labeling a far word can also be older than the route epoch by serial arithmetic (active 0, target 2, word 9), so "older words are never taken" and "far words are taken" disagree.
     - minor
     - Far is judged first, in every phase (Sideband).
     - Label bench: a stable far word arriving in labeling and in draining becomes the lookahead word.
   * - D4
     - Several sentences of Sideband, Joining parts and Heads and epochs assume that a head carries its sender's route epoch, and the reason given for never taking older words no longer holds.
     - minor
     - Rewritten with the change. The hold of B1 stays as a hold of the run (row E1 below).
     - None.

The reviewer also found sound: the hang of Joining parts resolves under both rules with the far neighbor on any port, with several far neighbors, and with the far link falling and rising again; heads not yet allocated stay within seven epochs of their receiver; the node removal argument becomes exact for routes made from a fallback lookahead word of an older epoch; the winning end of a join honors the losing end's heads with its own labels and still never takes a losing word. Not checked: the RTL, the 4D build case by case, the 3,000-cycle bound, ordered flows, a reset during a join or a hold, and rings of parts.

Review of the dead-neighbor rule, the word timing and the run hold
==================================================================

Building the tag and the far lookahead word of the last review left three open points: removal of a flagged node (C3, D1), the cycle from which a received word counts (C1), and a burst of link falls in ``link_flap_burst_3d`` after which a group of routers stayed in draining seven epochs ahead. We wrote a candidate rule for removal (a candidate whose neighbor is dead in the router's own word of the route epoch counts as down) and the timing sentence, and then, for the burst, first a flag wait and then a run hold. Each change went to one reviewer with no part in it, who read the requirements, the plan, the specification and the earlier rows, worked cases by hand, and read neither RTL nor tests. Rows E are the first round, F the flag wait, which was not adopted, and G the run hold. A simulation of the burst with the debug state of every input VC showed the cycle of row E1: routers at active 0 and target 7 in draining, held by old-epoch heads queued behind worms without credits, and their neighbors at 7 and 14 in labeling, leaving them out as flagged, with heads that waited for a re-route that labeling defers to draining.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - E1
     - A router that leaves a flagged neighbor out did not drain, so a head there whose candidates were all down (a port not in use at decode, a failing next hop, an epoch older than ``active``) waited for a re-route. Behind it, worms from the flagged router kept their output VCs, and the flagged router's old-epoch head never reached the front.
     - serious
     - The router drains while it leaves a flagged neighbor out and only its run waits for the neighbor to be counted again (Joining parts).
     - ``link_flap_burst_3d`` runs every router in the newest epoch within the bound. ``far_epoch_drain_3d``, ``far_epoch_drain_4d``.
   * - E2
     - A node completes its removal in its part, then a link to another part far behind rises. The far router counts the node as safe and alive, runs its epoch and routes into the node.
     - serious
     - A neighbor left out of the rounds, far or flagged, whose last word advertises removal counts as faulty (Sideband).
     - ``label_3d_removal_far``, ``label_4d_removal_far`` (fail on a copy without the rule). A node whose idle word between its own runs is neither far nor flagged is closed by row H3 below: ``label_3d_removal_flagged``, ``label_4d_removal_flagged``.
   * - E3
     - The held-port exception of Heads and epochs did not name the dead-neighbor rule, and the drain bound said a candidate cannot go down in draining.
     - minor
     - Both sentences name the rule.
     - ``fv_drain`` ends its window when the mask of alive neighbors changes.
   * - E4
     - The timing sentence did not say whether the cycle between a decision and the new target can start the same epoch again.
     - minor
     - The sentence is stated at the pins, and the controller takes an offer only while it is newer than its own target and active.
     - ``label_3d_all_far``.
   * - E5
     - The protocol model did not cover the changed rules.
     - minor
     - See Protocol model in the specification.
     - ``make model``.
   * - F1
     - A flag-wait re-route from the active labels sinks a packet that the target labels deliver.
     - serious
     - Not adopted. The run hold re-routes in draining, from the target labels.
     - None.
   * - F2
     - A re-route in flight when the flag wait ends leaves a head routed under the active labels that the drain does not count.
     - serious
     - Not adopted, as F1. Row G6 keeps the part that remains.
     - None.
   * - G1
     - Two parts join over two links. A packet for the losing seam router waits at the winning end for a port that never comes into use, and the worms behind it hold the losing router's drain. This held under the drain hold too.
     - serious
     - A stable word of any epoch is a lookahead word, and heads are judged by equality with the receiver's epochs (rows H1 and H2 below).
     - ``join_two_links_3d``, ``join_two_links_4d``.
   * - G2
     - A head whose only port is not in use is re-routed again and again in draining, lowest VC first, and can keep the port's other VCs from their re-routes.
     - minor
     - Open.
     - None.
   * - G3
     - The lookahead word of a flagged port stays as it was while the neighbor drains, so a head can be routed from stale labels toward a node that became unsafe and sunk one hop further.
     - minor
     - The node became unsafe only because its neighbors counted the flagged router as unsafe in every subnetwork. A flagged router now counts as safe in the labels, and only the masks toward it follow its lookahead word (row H1 below).
     - ``flagged_pair_reroute_3d``, ``flagged_pair_reroute_4d``.
   * - G5
     - The idle relabel compares a far port with a safe, not removed neighbor, so a far node being removed causes one extra epoch, and a removal command cleared around the run can leave the node dead until the next trigger.
     - minor
     - Open.
     - None.
   * - G6
     - The specification does not say from which cycle a re-route takes its epoch.
     - minor
     - Open.
     - None.
   * - G7
     - Nodes inside a group of flagged routers can be unreachable for the neighbors, which now drain and re-route, so their packets are sunk.
     - serious
     - The masks toward a flagged router follow its lookahead word, so a destination behind it stays reachable through it (row H1 below).
     - ``flagged_pair_reroute_3d``, ``flagged_pair_reroute_4d``.

Row G4 (the ``alive`` sentence of Sideband) and G8 (sentences and assertions still naming the drain hold) were fixed in the text. The reviewers also found sound: the dead-neighbor rule closes the removal of a flagged node (C3, D1) and the fallback lookahead word, never re-routes a head back onto the dead port and cuts no worm; with the run hold the two reasons of row B1 are answered by the tag and the dead-neighbor rule; the far removed neighbor does not relabel without end. Not checked: the RTL, the 4D build case by case, the 3,000-cycle bound in numbers, ordered flows, a reset during a join, and rings of parts.

Review of lookahead words of any epoch and head epochs by equality
==================================================================

Three cases were left by the rules above: a packet for a healthy node sunk by a router that drains with two flagged neighbors left out (G7, with G3 one hop further), a join over two links that hangs at the winning end (G1), and a removed node counted as alive by a router ahead of it (E2). We proposed three changes: a stable word of any epoch becomes a lookahead word, a flagged neighbor counts with the labels of its lookahead word, and a neighbor's removal flag is taken from its last word when no word of the target is kept. One reviewer with no part in the proposal read the requirements, the plan, the specification and the earlier rows and worked the cases by hand. The reviewer read no RTL and ran no model. The reviewer found the three cases closed by the proposal as written and the faults below, which were fixed before the RTL was written. Row H4 was found afterwards by the protocol model.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - H1
     - In the 4x4x4 mesh with (1,3,1), (2,2,1) and (3,2,1) faulty, ``OVERRIDE`` at (1,1,1) names its x+ neighbor in the seventh epoch, so (1,1,1), (2,1,1) and (3,1,1) are unsafe in xy+ there, and the eighth write clears it. (2,1,1) and (3,1,1) are held seven ahead and flagged. Counted with their lookahead labels, they keep (1,1,1) unsafe, and once they catch up the three hold each other unsafe through words of the new epoch, so every router runs it with labels that differ from the fixpoint and packets through (1,1,1) are sunk.
     - serious
     - A flagged neighbor counts as safe in the router's own labels, which are formed from scratch. Only the router's ``usable`` bits toward it and the dead-end term on its port follow its lookahead word, and they are clear while the port has none (Sideband, Joining parts).
     - ``label_3d_flagged_unsafe_seed64``, ``label_4d_flagged_unsafe_seed65``, ``label_3d_flagged_pair_seed62``, ``label_4d_flagged_pair_seed63``, ``flagged_pair_reroute_3d``, ``flagged_pair_reroute_4d``, assertions ``FlaggedSafeInLabels`` and ``FlaggedMasksFromLookahead``.
   * - H2
     - Parts at epochs 8 and 0 join. The winning end takes the losing end's stable word of 0 as a lookahead word and routes a head with epoch 0, which waits unsent while the losing router runs 2 and 9. At its receiver 0 is then seven epochs newer than 9 by serial arithmetic, so the head is neither re-routed nor counted by the drain, and its route of epoch 0 is honored after the router runs 9 (row K2 again).
     - serious
     - The input ports judge a head's epoch by equality: equal to ``target`` is current, equal to ``active`` is old and honored, anything else is re-routed and counted by the drain until then (Heads and epochs). A head is misread only after its receiver has moved sixteen epochs.
     - ``ip3d_x_epoch_far_seed1`` and the other ``epoch_far``, ``epoch_between``, ``epoch_active`` and ``epoch_return`` input-port tests, assertions ``StaleHeadNeverHonored`` and ``DecodedOtherEpochStaysOld``.
   * - H3
     - A node's removal command is set while it is held seven ahead. It runs and starts the next epoch with removal, and the neighbor that leaves it out as flagged holds its idle word without removal as the lookahead word. Counting removal from the lookahead word and from the last word would disagree.
     - minor
     - The removal flag comes from the kept word of the target or from the last word, never from a lookahead word (Sideband).
     - ``label_3d_removal_flagged``, ``label_4d_removal_flagged``, assertion ``RemovalFromLastWord``.
   * - H4
     - The proposal also cleared the stability count when the lookahead word of a flagged port changed. That word is the neighbor's kept word of the active epoch while the router labels and its last stable word while it drains, so when the two differ every entry to draining clears the count and sends the router back to labeling. In the message model, (1,0,0) of the 2x2x3 mesh then never stays in draining, its re-routes wait, and the held router beside it is never released.
     - serious
     - A change of a flagged port's lookahead word changes only the masks toward it and clears no count (Joining parts).
     - ``sr_epoch_messages`` flagged relabel run in ``make model``.

The reviewer also found sound: the three cases close on both builds with the rules above; a flagged router sees the router that leaves it out as far once its words settle, so its labels do not read that router's; the count cleared by a change of a flagged port's lookahead word cannot livelock; a node whose removal is cleared counts as alive from its next word; the completion argument of Node removal holds with the removal flag taken from the last word; and no wait of rows B1, E1 or G1 comes back. Not checked: the RTL, the models, the 3,000-cycle bound in numbers, rings of parts (K1), joins over three or more links, ordered flows and the epoch-change indication.
