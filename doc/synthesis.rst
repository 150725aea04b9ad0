Synthesis
=========

The block is synthesized with the stock OpenROAD flow for ASAP7, one build per
module, and every netlist is timed before placement. The flow configuration in
``syn/top_config.mk`` selects the slang front end, hierarchical synthesis, the ABC
area script and RVT cells. RAM wrappers over 4,096 bits are built from 128 x 64
fakeregfile macros, and every other register is a flop.

Each build is a make target ``synth-<build>``, and ``make synth`` runs the builds
listed in ``SYNTH_BUILDS``. A build fails when any data path has negative slack.

Timing
------

OpenSTA reads the netlist with the slow-corner (SS) NLDM libraries and the
constraints of ``syn/top.sdc``. The clock is ideal and there are no wires, because
nothing is placed yet.

.. list-table::
   :header-rows: 1
   :widths: 40 30

   * - Constraint
     - Value
   * - clock period
     - 3.0 ns
   * - input and output delay, maximum
     - 0.6 ns
   * - input and output delay, minimum
     - 50 ps
   * - ``rst_n``
     - false path

The reset is excluded because it is one unbuffered net until placement. Only setup
is checked. The report (``syn/synth_report.tcl``) gives the cells, area and macros
of each top-level instance, the worst path, the ten worst endpoints, the worst and
total negative slack, and the failing endpoints of each instance.

Row boxes
---------

The front end makes one module per instance, so a flat array of 32 rows is mapped
as 32 separate modules. Yosys takes 16 minutes for one PV row in ``make
synth-pv-row``, so a flat PV array would take about eight hours. The two arrays are
therefore built in two steps. Each row module is synthesized whole
on its own, and the array is then synthesized at 32 rows with the row module as a
black box.

A build names its boxes in ``SYNTH_<build>_BLACKBOXES`` by the builds that made
them. From the netlist of such a build, ``syn/box_model.tcl`` writes a timing model
with the OpenSTA command ``write_timing_model`` and an abstract LEF view. The model
is taken at the slow corner with the same clock, with ``rst_n`` excluded and no
source latency, so it holds the setup time of every input, the clock-to-output
delay of every output and the input pin capacitances. The abstract only gives the
netlist a master to link against. Its area is the cell area at 70% utilization and
its pins are placed on M4 along one edge, so it is not fit for placement.

The boxed module is read as its port list only. The front end otherwise puts the
generate parameters of the row body on each box instance, and the hierarchy check
then rejects them. Units with interface ports (``bza_softmax``, ``bza_wb`` and the
other units of the top level) cannot be boxed, because the front end does not
support interface ports on a black box.

Paths inside a row are timed by the row build. Paths from the array into a row and
from a row back into the array are timed by the array build through the model,
with the load of all 32 rows on every shared net. Nets are not buffered before
placement, so the fan-out of the array's registers to 32 rows is timed unbuffered.

Results
-------

.. list-table::
   :header-rows: 1
   :widths: 30 12 12 8 10 28

   * - Build
     - Cells
     - Area (um\ :sup:`2`)
     - Macros
     - Worst slack
     - Target
   * - PV row ``bza_pv_row``
     - 694,433
     - 76,064.6
     - 0
     - +1.35 ns
     - ``make synth-pv-row``
   * - score row ``bza_score_row``
     - 177,226
     - 21,046.1
     - 0
     - +1.34 ns
     - ``make synth-score_row``
   * - score array ``bza_score``, 32 rows, rows boxed
     - 11,082 + 32 x 177,226 = 5,682,314
     - 675,124.3
     - 0
     - +1.68 ns
     - ``make synth-score``
   * - PV array ``bza_pv``, 32 rows, rows boxed
     - 84,704 + 32 x 694,433 = 22,306,560
     - 2,443,129.4
     - 0
     - +1.51 ns
     - ``make synth-pv``
   * - query loader ``bza_qload``, 32 rows
     - 11,893
     - 5,908
     - 16
     - +1.66 ns
     - ``make synth-qload``
   * - online softmax ``bza_softmax``, 32 rows
     - 1,399,400
     - 163,312
     - 0
     - +1.65 ns
     - ``make synth-softmax``
   * - write-back ``bza_wb``, 32 rows
     - 950,646
     - 136,354.0
     - 67
     - +0.97 ns
     - ``make synth-wb``
   * - fetch ``bza_fetch``
     - 161,536
     - 57,467
     - 128
     - +0.81 ns
     - ``make synth-fetch``
   * - front ``bza_front``
     - 97,756
     - 12,269.2
     - 0
     - +0.95 ns
     - ``make synth-front``
   * - scheduler ``bza_sched``
     - 75,537
     - 9,765
     - 0
     - +1.32 ns
     - ``make synth-sched``
   * - walker ``bza_walker``
     - 88,707
     - 14,227
     - 8
     - +1.16 ns
     - ``make synth-walk``
   * - append path ``bza_append``
     - 172,627
     - 34,650
     - 48
     - +0.69 ns
     - ``make synth-append``
   * - write tracker ``bza_tracker``
     - 84,588
     - 9,445
     - 0
     - +1.39 ns
     - ``make synth-tracker``
   * - top ``bza_top``, 32 rows, rows boxed
     - 3,126,129 + 32 PV and 32 score rows = 31,019,217
     - 3,560,717.3
     - 267
     - +0.55 ns
     - ``make synth-top-boxed SYNTH_ROWS=32``
   * - top ``bza_top``, 2 rows, rows boxed, on an earlier RTL
     - 2,128,482 + 2 PV and 2 score rows = 3,871,800
     - 523,146.7
     - 227
     - +0.71 ns
     - ``make synth-top-boxed``
   * - top ``bza_top``, 2 rows, flat, on an earlier RTL
     - 3,468,407
     - 443,665.5
     - 120
     - +0.70 ns
     - ``make synth-top SYNTH_ROWS=2``

The full-size counts add 32 times the row build to the cells of the array itself.
Synthesis does not optimize across a box boundary, so a flat build of the same
array can differ slightly. Every build of the table except the flat top is in
``SYNTH_BUILDS``, and no build has a path with negative slack. The two top builds are
described under Top level.

.. list-table:: Worst paths of the boxed arrays
   :header-rows: 1
   :widths: 16 28 28 28

   * - Build
     - Within the array
     - Into a row
     - Out of a row
   * - ``synth-score``
     - +1.68 ns, a partial product of the page factor (``u_factor``) to
       ``factor_exp_q``
     - +1.95 ns, ``query.wr_valid`` through the row select to ``wr_select``
     - +2.30 ns, ``score`` to the output port
   * - ``synth-pv``
     - not worse than the path into a row, which is the worst of the build
     - +1.51 ns, ``value_q0`` through the E4M3 decode to ``v_exp_q0`` of every
       row, one unbuffered net with a fan-out of 33
     - +2.51 ns, ``read_acc`` through the row OR to ``drain.rd_acc``

In the PV path into a row, 1.02 ns of the period is the setup time that the model
gives the ``v_exp_q0`` pin, which is the delay inside the row from that pin to its
first register.

Top level
---------

``make synth-top-boxed`` synthesizes ``bza_top`` at ``SYNTH_ROWS`` rows (2 by
default) with the PV and score rows boxed, from the same row builds. It takes 86
minutes at a peak of 8.1 GB. At 2 rows it has 2,128,482 cells and 328,925.4
um\ :sup:`2` outside the boxes, with 227 macros, and 3,871,800 cells and 523,146.7
um\ :sup:`2` with the four rows counted. The write-back unit (940,928 cells and 67
macros) and the append path (552,167 cells) are the largest units, and neither
depends much on the row count. The worst path has +0.71 ns of slack and runs in the
append path from ``check_data`` of the read stage to ``max_group``, as in
``make synth-append``. Paths into the boxes have at least +1.71 ns (from the
write-back unit's ``lse_count`` into a PV row) and paths out of them at least +2.26
ns (from a score row to the softmax's ``max_q``).

``make synth-top SYNTH_ROWS=2`` synthesizes the same top flat, rows included. Its
figures are from an earlier RTL and are not retaken, because the flow's synthesis
step alone, as ``make netlist-synth`` runs it, takes more than 3 hours of Yosys at a
peak of 7.7 GB for the flat 2-row top of a later RTL, so that top has no netlist. On
the earlier RTL the build took 95 minutes at a peak of 7.7 GB and had 3,468,407
cells, 443,665.5 um\ :sup:`2` and 120 macros. Its worst path lay in the append path,
from ``check_data`` of the read stage to ``max_group``, with +0.70 ns of slack. Its
timing report needs more than 11 GB of address space and passes under a 17 GB
limit.

``make synth-top-boxed SYNTH_ROWS=32`` synthesizes the full-size top with its 32 PV
and 32 score rows boxed. Outside the boxes it has 3,126,129 cells and 453,176.2
um\ :sup:`2` with 267 macros. With the 64 rows counted the design has 31,019,217
cells and 3,560,717.3 um\ :sup:`2`. The softmax (1,393,045 cells) and the write-back
unit (942,767 cells and 67 macros) are the largest units outside the boxes. The
worst path has +0.55 ns of slack at the slow corner and runs in the write-back unit
from ``lse_count`` of the writer through the divider's and converter's select nets
(fan-outs of 142 and 203 before buffering) to ``s1_exp`` of a converter lane. Paths
into the PV rows have at least +1.20 ns and paths out of them +2.51 ns, and the score
rows +1.91 ns in and +2.23 ns out.

.. list-table:: Synthesis of the boxed top at 32 rows
   :header-rows: 1
   :widths: 34 66

   * - Step
     - Time and memory
   * - row builds ``synth-pv-row`` and ``synth-score_row`` with their box models
     - 10 minutes together
   * - elaboration (slang front end)
     - 10 minutes, peak 0.68 GB
   * - synthesis and technology mapping, ABC one module after another
     - 51 minutes, peak 7.7 GB, 57% of it in ABC
   * - database
     - 1 minute, peak 8.1 GB
   * - cells, area and timing report
     - 3 minutes, peak 11.9 GB

The whole target took 76 minutes with two layout builds beside it on the machine,
and no build ran out of memory. The 2-row figures above are from an RTL whose bypass
buffer held its tokens in flops, so their append path is larger than that of the
32-row build.

The unit builds at 32 rows (the two arrays with their rows counted, the query
loader, softmax, write-back, fetch, front, scheduler, walker, append path and write
tracker) add up to 31,031,564 cells, 3,561,651 um\ :sup:`2` and 267 macros. Only the
top-level write arbiter (2,198 cells in the 32-row top) is left out of that sum, which
lies within 0.05% of the cells of the boxed 32-row top.

Write-back unit
---------------

``make synth-wb`` meets the 3.0 ns clock with +0.97 ns of worst slack and no failing
endpoint. The build has 950,646 cells, 136,354.0 um\ :sup:`2` and 67 macros. The
divider (484,040 cells, with the log-sum-exp stage ``bza_wb_lse``) and the
combiner's merge (230,964 cells) are the largest parts. Its worst path runs inside
the combiner's region buffer from bit 1 of the read index through the read decision
to bit 4 of it, and 1.04 ns of its 2.02 ns is one unbuffered inverter with a fan-out
of 33. The build takes 19 minutes at a peak of 3.3 GB, 17.5 minutes of it in Yosys.

The head of the combiner's request order is held in registers with a one-hot region
select, and the end of a burst releases its region from a register in the next
cycle (:doc:`microarchitecture`, Read engine, merge and row registers). Without
them the path from a register of ``order_rd`` through the queue's multiplexer, the
select of the burst's beat count in ``received`` by its port and region and the
compare with the read index to the beat counts that the end of a burst clears
misses the clock by 1.12 ns, with 259 failing endpoints. The gate that drives bit 0
of the head's region on that path has a fan-out of 67 and no buffer, and takes
2.06 ns.

Netlist checks
--------------

The netlist checks simulate synthesized netlists with the platform's RVT cell models
(``verilog/stdcell/*RVT*.v`` and ``empty.v``) and the fakeregfile model of
``syn/models``. ``make netlist-synth`` runs the flow's synthesis step for every
netlist that the checks use, without the timing report, and ``dv/netlist``
flattens each netlist onto the library cells and renames its top to
``<module>_netlist``, so that it can stand beside the RTL of its own submodules.

``make netlist-test`` runs one top-level test, ``NETLIST_TEST`` (by default
``decode_one_token``, a decode job from the descriptor ring to its completion
record), in the harness of ``dv/tb`` built at 8 rows. The units named in
``NETLIST_UNITS`` (by default the front ``bza_front`` and the query loader
``bza_qload`` at 8 rows) are replaced by their netlists, and the rest of the top is
RTL. A wrapper takes the header of the RTL module and connects the interface members
to the flattened ports of the netlist. The bound checkers of a replaced unit look
at its internal signals and are left out. So are the cover points of ``dv/sva``,
which look into the front, and the query monitor, which looks into the query loader
and is cut from a copy of ``bza_fetch_account.sv``. The port checkers and the other
monitors stay. The scoreboard checks the job's record and output bytes as in every
other test.

The harness runs no test below 8 rows, because a decode job has 8 query rows, so
the flat top at ``SYNTH_ROWS=2`` cannot run a job. A flat top at 8 rows would have
about 8.7 million cells (six more PV and score rows at 871,659 cells each on the
3.47 million of the 2-row top). Verilator takes 7 minutes and 2.8 GB for the front
and query loader netlists (109,218 cells) and the C++ compile another 16 minutes on
two cores, so the flat top at 8 rows is out of reach on this machine.

``make netlist-xreset`` simulates the flat top at ``SYNTH_ROWS`` rows
(``NETLIST_XRESET``, by default ``top``) in Icarus, with every register and macro
word at X. The inputs that are valids or readies are low and every other input is X.
``rst_n`` is held low for 8 cycles and then high for 16. From the first clock edge
in reset on, every ``valid`` and ``ready`` output of the AXI ports and the AXI4-Lite
slave and ``irq`` must be low, and after reset they must be known. Before Icarus
reads it, the netlist is cut to the fan-in cone of these outputs, which leaves
their values unchanged. The whole netlist would not fit, because Icarus takes 46 MB
for the 10,078 cells of the query loader, which scales to about 16 GB for the 2-row
top. Timing checks are compiled out, because every delay of the cell models is zero.
``make netlist-xreset-<build>`` runs the same check on the netlist of a unit build,
where its outputs need only be known.

``make netlist-xreset-top-boxed`` runs the same check on the netlist of ``make
synth-top-boxed`` in the same ``BUILD``, at the row count it was built with. The
Verilog front end of Yosys needs about 70 bytes per byte of netlist, so the 386 MB
netlist of the 32-row top cannot be read or flattened whole in 8 GB. ``dv/netlist``
therefore cuts the cone one module at a time. Each module is read alone, with its
submodules as black boxes, and is cut to the output ports that its parents read.
Inputs that a submodule's cut does not read are detached in the parent, and the cuts
are repeated until nothing changes. The cuts are then flattened and cut again bit by
bit. The PV and score rows named in ``XRESET_X_BOXES`` (by default both) drive their
outputs X and read none of their inputs, and the run reports every row left in the
cone. No row is left in the cone at 32 rows, so no control output depends on a row,
and the check does not depend on how the rows are modelled. With ``XRESET_X_BOXES``
empty the rows are filled in from the netlists of ``make synth-pv-row`` and ``make
synth-score_row``, but the module cuts keep whole ports, and the rows then take more
than 8 GB. The 32-row run takes 12 minutes at a peak of 5.3 GB, in the final
flattening.

.. list-table:: Netlist checks
   :header-rows: 1
   :widths: 26 26 18 30

   * - Check
     - Netlist
     - Result
     - Target
   * - ``decode_one_token`` in the harness at 8 rows
     - front (99,140 cells) and query loader at 8 rows (10,078 cells, 8 macros)
     - pass
     - ``make netlist-test``
   * - reset from X
     - front, 58,663 cells in the cone
     - pass, 18 outputs
     - ``make netlist-xreset-front``
   * - reset from X
     - query loader at 8 rows, 1,803 cells in the cone
     - pass, 6 outputs
     - ``make netlist-xreset-netlist-qload``
   * - reset from X
     - write arbiter ``bza_wr_arb`` (2,195 cells), 382 cells in the cone
     - pass, 12 outputs
     - ``make netlist-xreset-netlist-wrarb``
   * - reset from X
     - flat top at 2 rows
     - not run, the flat top's synthesis does not finish here (see Top level)
     - ``make netlist-xreset``
   * - reset from X
     - boxed top at 32 rows (``make synth-top-boxed SYNTH_ROWS=32``), 463,143 cells
       and 75 macros in the cone, no PV or score row in the cone
     - pass, 17 outputs, low in reset
     - ``make netlist-xreset-top-boxed SYNTH_ROWS=32``

The same harness build also runs the 122 lines of ``dv/tests/cases/ci.list`` whose
tests fit 8 rows (116 tests), given to it with ``+list`` and with ``+rows8`` naming
the same binary (not a make target). 121 pass, and ``append_overlap_five_jobs``
fails as its entry in ``known_issues.list`` states.

A copy of the query loader netlist with bit 0 of the query data (``query.wr_data``)
inverted by an added inverter cell fails ``decode_one_token``, with 16 output bytes
and 8 log-sum-exp values different from the model, so the netlist is in the loop.
The copy is built beside the front netlist under another ``BUILD`` folder, with
``make BUILD=<folder> <folder>/netlist/tb/Vbza_top``.

The unit checks cover the AXI4-Lite handshakes and ``irq`` (front) and the write
port (arbiter). The read ports, whose handshakes come from the fetch unit, are
checked on the routed read port below.

Routed netlists
~~~~~~~~~~~~~~~

The flat top cannot be synthesized on this machine in a session, so the requirement
that the top leaves reset with every control output known is checked on the units
that drive those outputs, in their laid-out form. ``make pnr-xreset-<build>`` takes
the final netlist of a routed build (``6_final.v`` of the flow), with the buffers,
the clock tree and the hold repair of its layout, and runs the same reset check on
it. The fill, tap and decap cells are read as the empty modules of the platform, and
the netlist is cut to the cone of the outputs whose names end in ``valid``,
``ready``, ``busy`` or ``irq``. Inputs with those endings are held low, and every
other input is X. A strobe with another name is added to the list of its build
(``PNR_<build>_XRESET_CONTROLS``). ``doorbell_error`` goes from the register file to
the interrupt unit, so it is checked as an output of ``pnr-front-regs`` and held low
as an input of ``pnr-front-irq``. The write tracker's ``hold`` answers a check, so it
is checked on ``pnr-tracker`` and held low on ``pnr-append-write`` and
``pnr-fetch-issue``. The divider's ``start`` and ``done`` are added to
``pnr-append-div``, and the grant queue's ``full``, which holds back the issue
stage, to ``pnr-sched-grant``. The issue strobes ``issue_fire`` and ``issue_first`` are
added to ``pnr-sched-track`` (``fire`` and ``fire_first`` to ``pnr-sched-issue``), and
the write queue's pops and ``space`` to ``pnr-wb-wrq``. The burst issue takes the job
kills, ``can_alloc`` of the reorder buffers and the merge stage's ``blk_pop`` and
``part_end``, which are added to ``pnr-fetch-issue``. The read port, the register
file and the interrupt unit drive ports of the top, so their checked outputs must
also be low from the first edge in reset (``PNR_XRESET_LOW``). The testbench uses
the port names of the netlist, escaped, because a flattened interface member (such
as ``err.valid``) and a plain port (``err_valid``) are different ports. ``make
pnr-xreset`` runs every build of ``PNR_BUILDS`` except the datapath builds, which
have no such port, and fails on a build without a routed netlist.

.. list-table:: Reset check on routed netlists
   :header-rows: 1
   :widths: 30 16 14 16 24

   * - Build
     - Cells in the cone
     - Outputs
     - Result
     - Target
   * - interrupt ``bza_irq``
     - 844
     - 1
     - pass, low in reset
     - ``make pnr-xreset-front-irq``
   * - read port ``bza_rdport``
     - 96
     - 7
     - pass, low in reset
     - ``make pnr-xreset-fetch-rdport``
   * - completion writer ``bza_cpl_writer``
     - 628
     - 4
     - pass
     - ``make pnr-xreset-front-cpl``
   * - register file ``bza_regs``
     - 3,042
     - 8
     - pass, low in reset
     - ``make pnr-xreset-front-regs``
   * - descriptor fetch ``bza_desc_fetch``
     - 2,350
     - 7
     - pass
     - ``make pnr-xreset-front-desc``
   * - append writer ``bza_append_write``, layout at 10% with pins on M4 and M5
     - 620
     - 7
     - pass
     - ``make pnr-xreset-append-write``
   * - scheduler grant queue ``bza_sched_grant``
     - 536
     - 5
     - pass
     - ``make pnr-xreset-sched-grant``
   * - append source read ``bza_append_read``
     - 2,488
     - 7
     - pass
     - ``make pnr-xreset-append-read``
   * - write-back serializer ``bza_wb_ser``
     - 4
     - 1
     - pass
     - ``make pnr-xreset-wb-ser``
   * - scheduler job tracker ``bza_sched_track``
     - 14,507
     - 1
     - pass
     - ``make pnr-xreset-sched-track``
   * - write tracker ``bza_tracker``, 4 entries
     - 21,768
     - 9
     - pass
     - ``make pnr-xreset-tracker``
   * - write-back write queue ``bza_wb_wrq``
     - 89
     - 2
     - pass
     - ``make pnr-xreset-wb-wrq``
   * - walker table cache ``bza_walk_prefetch``
     - 2,002
     - 2
     - pass
     - ``make pnr-xreset-walk-prefetch``
   * - query loader ``bza_qload``
     - 2,576
     - 6
     - pass
     - ``make pnr-xreset-qload``
   * - ready list ``bza_wb_ready``
     - 9,255
     - 4
     - pass
     - ``make pnr-xreset-wb-ready``
   * - combiner read engine ``bza_wb_comb_read``
     - 2,223
     - 2
     - pass
     - ``make pnr-xreset-wb-comb-read``
   * - walker translation ``bza_walk_xlate``
     - 1,122
     - 2
     - pass
     - ``make pnr-xreset-walk-xlate``
   * - scheduler issue ``bza_sched_issue``
     - 999
     - 6
     - pass
     - ``make pnr-xreset-sched-issue``
   * - reorder buffer ``bza_reorder``, one of four
     - 35
     - 2
     - pass
     - ``make pnr-xreset-fetch-reorder``
   * - token merge ``bza_kv_merge``
     - 3,348
     - 3
     - pass
     - ``make pnr-xreset-fetch-merge``
   * - append reservation ``bza_append_rsv``
     - 3,373
     - 6
     - pass
     - ``make pnr-xreset-append-rsv``
   * - KV burst issue ``bza_kv_issue``
     - 2,661
     - 7
     - pass
     - ``make pnr-xreset-fetch-issue``

The burst issue's ``blocks.ready`` does not depend on the offered block while
``blocks.valid`` is low, so it is known although the testbench drives that block as
X.

Driven as X, ``doorbell_error`` makes ``irq`` X in every cycle after reset, through
the ring-error bit of ``irq_status``. The routed netlists of the divider,
``pnr-sched-queue`` and ``pnr-wb-wr`` were not kept from their layout runs, so the
check has not run on them, nor on a build without a routed netlist. The write arbiter, which drives the AXI4
write port of the top, has no layout build, and its check runs on its synthesized
netlist only.

Not synthesized
---------------

* ``bza_top`` at 32 rows flat (see Top level). A flat build would also
  elaborate the PV array at 32 rows, which alone takes 41 minutes in ``make
  synth-pv``, and it would map the softmax and the write-back unit whole, because
  their interface ports cannot be boxed.
* The PV and score arrays flat at 32 rows (see Row boxes).
* Hold is not checked before placement, and only the slow corner is modelled there.
  Both are checked on the layouts below.

Layout
------

``make pnr`` takes every build in ``PNR_BUILDS`` of the Makefile through the stock
OpenROAD flow for ASAP7, from synthesis to a routed and filled layout, and ``make
pnr-<build>`` runs one build. It runs outside CI. Every build uses the same
configuration, ``syn/pnr_config.mk``, which includes ``syn/top_config.mk`` so that
synthesis matches ``make synth``, and the same constraints, ``syn/pnr.sdc``. A build
passes when every signal net is routed, the detailed router reports no DRC violation,
and no path has negative setup or hold slack at either corner.

``syn/pnr_report.tcl`` reads the routed database, the parasitics that the flow
extracted from it and the router's metrics, times the layout at both corners and prints
one row of the results table. It fails when a result or a figure is missing, and when
the build misses a criterion, in which case it also prints the failing path. ``make
pnr`` fails when any build fails, and ends with the rows of every build that reached
the report.

.. list-table:: Corners
   :header-rows: 1
   :widths: 15 40 25

   * - Corner
     - Libraries
     - Supply and temperature
   * - WC (slow)
     - SS NLDM, RVT
     - 0.63 V, 100 C
   * - BC (fast)
     - FF NLDM, RVT
     - 0.77 V, 0 C
   * - both, fakeregfile macro
     - ``fakeregfile_128x64.lib``, operating conditions ``tt_1.0_25.0``
     - 0.7 V, 25 C

The supply and temperature are the nominal conditions of the libraries that the flow
reads at each corner (``WC_LIB_FILES`` and ``BC_LIB_FILES`` of
``syn/top_config.mk``). The platform's ``BC_TEMPERATURE`` is 25 C, but every FF
library is characterized at 0 C. The fakeregfile macro has one timing model, at its
own typical corner, which is used at both corners. Setup and hold are repaired and
checked at both corners.

.. list-table:: Constraints and flow settings
   :header-rows: 1
   :widths: 40 40

   * - Setting
     - Value
   * - clock period
     - 3.0 ns
   * - input and output delay, maximum
     - 0.6 ns
   * - input and output delay, minimum
     - 50 ps
   * - reference of the port delays
     - clock pin of one flop of the build
   * - timing exceptions
     - none
   * - core utilization
     - 40%, 30% or 20% for five builds (see below)
   * - macro halo
     - 2 um on each side
   * - pins
     - one track apart on M4 and M5, two tracks for ``pnr-qload``, on M4 to M7 for
       ``pnr-append-write``
   * - hold repair margin
     - none, 10 ps for ``pnr-walk-prefetch`` and ``pnr-wb-ready``
   * - timing repair
     - every violating endpoint (``TNS_END_PERCENT = 100``)
   * - threads per flow
     - 3

Synthesis times the ports against the ideal clock edge. After clock tree synthesis the
registers of a build see the insertion delay of the tree and the ports do not, so an
input that drives a register or a RAM macro directly misses hold by about that delay.
With the synthesis constraints, the read data into the query loader's staging RAM
misses hold by 0.28 ns at the slow corner, more than hold repair can fix within its
buffer limit. In the assembled design every port of a unit meets a register of
a neighbouring unit on the same tree. The port delays are therefore given relative to
the clock pin of one flop of the build (``-reference_pin``), so after clock tree
synthesis they start and end at that pin's insertion delay at each corner. Before
that the clock is ideal, and the constraints are those of synthesis. ``rst_n`` is
timed like any other input, because the flow buffers it.

A sub-module build has a pin for every bit of its ports, so pins are placed on every
track of M4 and M5. Two builds have more pins than the edge of a core at 40%
utilization can hold, and their core is sized for the pins instead
(``PNR_<build>_UTILIZATION`` in the Makefile): ``pnr-wb-ser`` at 20% (2,824 pins on
3,135 cells, which do not fit the edge at 40%) and ``pnr-fetch-merge`` at 30%.
``pnr-append-write`` has 8,552 pins on 13,524 cells. Its pins are placed on M4 and
M6 at the left and right edges and on M5 and M7 at the top and bottom
(``PNR_<build>_HOR_PIN_LAYERS`` and ``_VER_PIN_LAYERS``), so its core stays at 30%
and its die at 74.3 um square. Its clock pin is placed first, at the middle of the
left edge, and the other pins keep 1 um away from it (``PNR_<build>_CLOCK_KEEPOUT``,
``syn/pnr_clock_pin.tcl``), because data pins on the neighbouring tracks leave
spacing violations at the clock net. ``pnr-append-rsv`` and ``pnr-walk-out`` are
placed at 30% as well, because at 40% detailed routing leaves thousands of
violations open in them.

Builds
~~~~~~

Only the query loader is laid out whole. Every other unit is over about 40,000 cells,
so it is laid out as its sub-modules, each with the parameters that its parent gives
it, or at fewer lanes or entries where the RTL has a parameter for that. The full-size
design, the two arrays and ``bza_top`` are not laid out.

.. list-table:: Layout builds
   :header-rows: 1
   :widths: 14 16 52 18

   * - Unit
     - Build
     - Module and parameters
     - Cells after synthesis
   * - query loader
     - ``pnr-qload``
     - ``bza_qload``, 32 rows, whole
     - 11,974
   * - scheduler
     - ``pnr-sched-queue``
     - ``bza_sched_queue``, ``SET_DROP`` 1, ``RESERVE_AT_ISSUE`` 0
     - 36,324
   * - 
     - ``pnr-sched-issue``
     - ``bza_sched_issue``, ``RESERVE_AT_ISSUE`` 0
     - 3,180
   * - 
     - ``pnr-sched-track``
     - ``bza_sched_track``
     - 15,190
   * - 
     - ``pnr-sched-grant``
     - ``bza_sched_grant``, ``RESERVE_AT_ISSUE`` 0
     - 14,759
   * - walker
     - ``pnr-walk-prefetch``
     - ``bza_walk_prefetch``
     - 14,276
   * - 
     - ``pnr-walk-xlate``
     - ``bza_walk_xlate``
     - 6,290
   * - 
     - ``pnr-walk-out``
     - ``bza_walk_out``
     - 26,665
   * - front
     - ``pnr-front-regs``
     - ``bza_regs``
     - 4,347
   * - 
     - ``pnr-front-desc``
     - ``bza_desc_fetch``
     - 7,292
   * - 
     - ``pnr-front-cpl``
     - ``bza_cpl_writer``
     - 3,086
   * - 
     - ``pnr-front-irq``
     - ``bza_irq``
     - 808
   * - 
     - ``pnr-front-stats``
     - ``bza_stats``
     - 2,696
   * - fetch
     - ``pnr-fetch-rdport``
     - ``bza_rdport``, one of four ports
     - 2,014
   * - 
     - ``pnr-fetch-reorder``
     - ``bza_reorder``, one of four ports, 16 macros
     - 2,256
   * - 
     - ``pnr-fetch-issue``
     - ``bza_kv_issue``
     - 31,432
   * - 
     - ``pnr-fetch-merge``
     - ``bza_kv_merge``
     - 27,653
   * - write tracker
     - ``pnr-tracker``
     - ``bza_tracker``, 4 entries of 16
     - 24,560
   * - append path
     - ``pnr-append-read``
     - ``bza_append_read``
     - 16,490
   * - 
     - ``pnr-append-rsv``
     - ``bza_append_rsv``
     - 27,420
   * - 
     - ``pnr-append-write``
     - ``bza_append_write``
     - 13,524
   * - 
     - ``pnr-append-div``
     - ``bza_append_div``, one of two
     - 1,637
   * - 
     - ``pnr-append-lane``
     - ``bza_append_lane``, one of 32 quantizer lanes
     - 2,369
   * - write-back
     - ``pnr-wb-ser``
     - ``bza_wb_ser``
     - 3,135
   * - 
     - ``pnr-wb-wrq``
     - ``bza_wb_wrq``, the scratch or the output queue
     - 25,743
   * - 
     - ``pnr-wb-wr``
     - ``bza_wb_wr``
     - 38,020
   * - 
     - ``pnr-wb-comb-read``
     - ``bza_wb_comb_read``, the combiner's read engine
     - 6,738
   * - 
     - ``pnr-wb-ready``
     - ``bza_wb_ready``, the ready list and combine queue
     - 9,577
   * - softmax
     - ``pnr-softmax-exp2``
     - ``bza_exp2``, 1 lane of 32
     - 36,046
   * - 
     - ``pnr-softmax-sum``
     - ``bza_acc_lane``, 1 lane of 32 (running sum)
     - 3,066
   * - 
     - ``pnr-softmax-scale``
     - ``bza_mul_add``, 32 x 24 bits, 1 lane of 32 (probability times V scale)
     - 7,724
   * - PV array
     - ``pnr-pv-lane``
     - ``bza_pv_lanes``, 1 accumulator lane of 128 in a row
     - 5,573
   * - score array
     - ``pnr-score-tree``
     - ``bza_csa_tree``, 129 terms of 44 bits (the dot-product tree of a row)
     - 39,341
   * - 
     - ``pnr-score-count``
     - ``bza_csa_tree``, 128 terms of 8 bits (the sign count of a row)
     - 6,393

Not laid out
~~~~~~~~~~~~

The following are not laid out. Apart from the bypass buffer, none of them has a parameter that would bring it
under about 40,000 cells without an RTL change.

.. list-table:: Not laid out
   :header-rows: 1
   :widths: 40 20 40

   * - Module
     - Cells after synthesis
     - Reason
   * - job table ``bza_job_table``
     - 80,349
     - the 64 jobs are a package constant
   * - metadata hub ``bza_meta_hub``
     - 81,320
     - its request count and buffers are package constants
   * - append bypass buffer ``bza_append_bypass``
     - 5,087 and 32 macros
     - under 40,000 cells since its token data is in RAM, but it has no layout build
   * - partition combiner ``bza_wb_comb``
     - 118,705
     - no parameter
   * - write-back divider ``bza_wb_div``
     - 466,426
     - its 32 lanes are a package constant
   * - write-back log-sum-exp ``bza_wb_lse``
     - 83,326
     - no parameter and no sub-module, its stages are written out in one module
   * - write-back converter ``bza_wb_conv``
     - 66,689 at 2 rows
     - its 32 lanes are a package constant, and it does not elaborate at 1 row
   * - softmax rows ``bza_softmax_rows``
     - 48,277 at 1 row
     - laid out as its exponent, running-sum and scale sub-modules instead
   * - scheduler ``bza_sched``
     - 40,855 at a queue depth of 4
     - laid out as its four sub-modules at full size instead

The logic of each unit's own module outside its sub-modules (the wiring and arbitration
of ``bza_fetch``, ``bza_walker``, ``bza_front``, ``bza_append`` and ``bza_wb``) is not
laid out on its own. The softmax unit ``bza_softmax`` does not elaborate at fewer than
32 rows, because the score interface carries all 32 rows.

Results
~~~~~~~

.. list-table:: Routed layouts, worst slack with total negative slack in brackets (ns)
   :header-rows: 1
   :widths: 20 9 9 6 11 11 11 11 6 6

   * - Target
     - Cells
     - Area (um\ :sup:`2`)
     - Macros
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - Router DRC
     - Unrouted nets
   * - ``make pnr-fetch-reorder``
     - 5,459
     - 5099.1
     - 16
     - +1.629 (0.000)
     - +0.045 (0.000)
     - +1.721 (0.000)
     - +0.001 (0.000)
     - 0
     - 0
   * - ``make pnr-front-irq``
     - 849
     - 94.2
     - 0
     - +1.699 (0.000)
     - +0.077 (0.000)
     - +1.753 (0.000)
     - +0.054 (0.000)
     - 0
     - 0
   * - ``make pnr-append-div``
     - 1,716
     - 201.3
     - 0
     - +1.759 (0.000)
     - +0.069 (0.000)
     - +2.125 (0.000)
     - +0.048 (0.000)
     - 0
     - 0
   * - ``make pnr-softmax-sum``
     - 3,117
     - 339.4
     - 0
     - +1.483 (0.000)
     - +0.050 (0.000)
     - +1.991 (0.000)
     - +0.052 (0.000)
     - 0
     - 0
   * - ``make pnr-sched-issue``
     - 4,511
     - 589.9
     - 0
     - +1.390 (0.000)
     - +0.062 (0.000)
     - +1.611 (0.000)
     - +0.051 (0.000)
     - 0
     - 0
   * - ``make pnr-walk-xlate``
     - 10,850
     - 1130.6
     - 0
     - +1.036 (0.000)
     - +0.079 (0.000)
     - +1.458 (0.000)
     - +0.050 (0.000)
     - 0
     - 0
   * - ``make pnr-qload``, pins two tracks apart
     - 15,700
     - 6190.6
     - 16
     - +1.378 (0.000)
     - +0.068 (0.000)
     - +1.720 (0.000)
     - +0.019 (0.000)
     - 0
     - 0
   * - ``make pnr-append-lane``
     - 2,360
     - 274.8
     - 0
     - +1.201 (0.000)
     - +0.101 (0.000)
     - +1.840 (0.000)
     - +0.050 (0.000)
     - 0
     - 0
   * - ``make pnr-fetch-rdport``
     - 3,224
     - 445.6
     - 0
     - +1.543 (0.000)
     - +0.065 (0.000)
     - +1.679 (0.000)
     - +0.048 (0.000)
     - 0
     - 0
   * - ``make pnr-front-stats``
     - 3,114
     - 392.9
     - 0
     - +1.761 (0.000)
     - +0.065 (0.000)
     - +2.131 (0.000)
     - +0.049 (0.000)
     - 0
     - 0
   * - ``make pnr-front-cpl``
     - 3,456
     - 413.2
     - 0
     - +1.137 (0.000)
     - +0.062 (0.000)
     - +1.492 (0.000)
     - +0.048 (0.000)
     - 0
     - 0
   * - ``make pnr-front-regs``
     - 5,307
     - 643.0
     - 0
     - +1.075 (0.000)
     - +0.057 (0.000)
     - +1.521 (0.000)
     - +0.051 (0.000)
     - 0
     - 0
   * - ``make pnr-pv-lane``
     - 5,606
     - 649.6
     - 0
     - +1.249 (0.000)
     - +0.034 (0.000)
     - +1.872 (0.000)
     - +0.034 (0.000)
     - 0
     - 0
   * - ``make pnr-score-count``
     - 7,411
     - 796.7
     - 0
     - +0.693 (0.000)
     - +0.215 (0.000)
     - +1.295 (0.000)
     - +0.157 (0.000)
     - 0
     - 0
   * - ``make pnr-front-desc``
     - 8,726
     - 1218.1
     - 0
     - +1.007 (0.000)
     - +0.055 (0.000)
     - +1.460 (0.000)
     - +0.046 (0.000)
     - 0
     - 0
   * - ``make pnr-softmax-scale``
     - 7,796
     - 873.5
     - 0
     - +1.249 (0.000)
     - +0.033 (0.000)
     - +1.869 (0.000)
     - +0.039 (0.000)
     - 0
     - 0
   * - ``make pnr-sched-grant``
     - 15,466
     - 2180.9
     - 0
     - +1.339 (0.000)
     - +0.068 (0.000)
     - +1.672 (0.000)
     - +0.052 (0.000)
     - 0
     - 0
   * - ``make pnr-append-read``, on an earlier RTL
     - 18,638
     - 2099.9
     - 0
     - +0.161 (0.000)
     - +0.074 (0.000)
     - +1.057 (0.000)
     - +0.046 (0.000)
     - 0
     - 0
   * - ``make pnr-wb-ser``
     - 6,036
     - 517.8
     - 0
     - +0.845 (0.000)
     - +0.084 (0.000)
     - +1.365 (0.000)
     - +0.061 (0.000)
     - 0
     - 0
   * - ``make pnr-sched-track``
     - 15,189
     - 1739.1
     - 0
     - +1.361 (0.000)
     - +0.102 (0.000)
     - +1.744 (0.000)
     - +0.048 (0.000)
     - 0
     - 0
   * - ``make pnr-tracker``
     - 21,814
     - 2396.0
     - 0
     - +1.205 (0.000)
     - +0.066 (0.000)
     - +1.535 (0.000)
     - +0.051 (0.000)
     - 0
     - 0
   * - ``make pnr-wb-wrq``
     - 26,027
     - 3599.8
     - 0
     - +1.408 (0.000)
     - +0.067 (0.000)
     - +1.928 (0.000)
     - +0.050 (0.000)
     - 0
     - 0
   * - ``make pnr-fetch-issue``
     - 30,680
     - 4248.7
     - 0
     - +0.988 (0.000)
     - +0.076 (0.000)
     - +1.432 (0.000)
     - +0.044 (0.000)
     - 0
     - 0
   * - ``make pnr-walk-prefetch``
     - 19,870
     - 4893.0
     - 8
     - +0.407 (0.000)
     - +0.051 (0.000)
     - +1.133 (0.000)
     - +0.013 (0.000)
     - 0
     - 0
   * - ``make pnr-wb-ready``
     - 9,903
     - 2094.7
     - 3
     - +0.518 (0.000)
     - +0.048 (0.000)
     - +1.463 (0.000)
     - +0.007 (0.000)
     - 0
     - 0
   * - ``make pnr-wb-comb-read``
     - 6,886
     - 940.6
     - 0
     - +1.441 (0.000)
     - +0.070 (0.000)
     - +1.698 (0.000)
     - +0.044 (0.000)
     - 0
     - 0
   * - ``make pnr-fetch-merge``
     - 35,180
     - 4690.6
     - 0
     - +0.656 (0.000)
     - +0.047 (0.000)
     - +1.299 (0.000)
     - +0.044 (0.000)
     - 0
     - 0
   * - ``make pnr-append-rsv``
     - 33,349
     - 4282.3
     - 0
     - +0.087 (0.000)
     - +0.098 (0.000)
     - +0.956 (0.000)
     - +0.049 (0.000)
     - 0
     - 0
   * - ``make pnr-softmax-exp2``
     - 35,687
     - 4058.2
     - 0
     - +1.281 (0.000)
     - +0.048 (0.000)
     - +1.885 (0.000)
     - +0.026 (0.000)
     - 0
     - 0
   * - ``make pnr-score-tree``
     - 45,037
     - 4807.4
     - 0
     - +0.500 (0.000)
     - +0.284 (0.000)
     - +1.212 (0.000)
     - +0.190 (0.000)
     - 0
     - 0
   * - ``make pnr-sched-queue``
     - 36,947
     - 4872.8
     - 0
     - +0.441 (0.000)
     - +0.077 (0.000)
     - +1.147 (0.000)
     - +0.039 (0.000)
     - 0
     - 0
   * - ``make pnr-wb-wr``
     - 38,785
     - 5573.1
     - 0
     - +0.835 (0.000)
     - +0.089 (0.000)
     - +1.471 (0.000)
     - +0.047 (0.000)
     - 0
     - 0

Cells are counted after routing, with the buffers that the flow inserted and without
fill, decap and tap cells. The area is that of these cells and the macros. Every
routed build in the table passes. ``pnr-append-read`` was routed on an RTL of the
append path with four bypass slots.

Two builds repair hold with a margin of 10 ps (``PNR_<build>_HOLD_MARGIN``), because
an input port drives a pin of a fakeregfile tile with no register between, and the
tile's clock arrives about 48 ps after the reference flop's clock once the tree is
built. The flow repairs hold on global-route parasitics, and without a margin
detailed routing leaves such a path a few picoseconds short at the BC corner: 3 ps
from ``ram_rd_en`` to a read enable in ``pnr-walk-prefetch``, and 6 ps from
``push_scratch`` to the write data of the parameter RAM in ``pnr-wb-ready``. With
the margin ``pnr-walk-prefetch`` inserts 911 hold buffers, its detailed routing takes
most of its 86 minutes and peaks at 8.2 GB, and its BC hold slack is +0.013 ns.
``pnr-wb-ready`` inserts 88 and has +0.007 ns. A margin of 20 ps makes global
routing of ``pnr-walk-prefetch`` fail on congestion.

The query loader places its pins two tracks apart (``PNR_qload_PIN_TRACKS``). With a
pin on every track, its clock pin sits between two pins of ``part`` on M5, and
detailed routing leaves two spacing violations there. ``pnr-append-write`` has too
many pins to space them two tracks apart, so its clock pin is kept apart from the
others instead (see above).

``pnr-fetch-reorder`` registers the read data before the tile write data, so no
input port reaches a macro pin. Clock tree synthesis inserts 67 hold buffers, and the
worst WC hold path of the final report runs from that register through one of them
to a tile's ``wdata_in``. The build takes 13 minutes at a peak of 5.2 GB.

Detailed routing takes most of the run time of a build, from 3 minutes for
``pnr-front-irq`` to 79 of the 106 minutes of ``pnr-append-read``. The four largest
datapath and queue builds need the most memory, and were run one at a time:
``pnr-score-tree`` 23 minutes at a peak of 5.7 GB, ``pnr-softmax-exp2`` 38 minutes at
9.4 GB, ``pnr-sched-queue`` 40 minutes at 10.9 GB and ``pnr-wb-wr`` 54 minutes at
12.4 GB. At 30% ``pnr-append-rsv`` takes 43 minutes at 12.0 GB, and
``pnr-fetch-merge`` 51 minutes at 12.8 GB, the largest peak of any build.

The worst setup path of ``pnr-append-read`` at the slow corner (+0.161 ns) has no
register on it. It enters at ``table_slot``, selects that job's block-table pointer,
adds the offset of the entry and leaves at ``source_rd.req_addr``, so both port
delays of 0.6 ns fall on it. The worst path between registers, from ``check_data``
to ``max_group``, has +0.167 ns.

Builds without a result
~~~~~~~~~~~~~~~~~~~~~~~

Of the 34 builds in ``PNR_BUILDS``, 31 pass on the present RTL and
``pnr-append-read`` passes on an earlier RTL of the append path (above).
``pnr-append-write`` and ``pnr-walk-out`` have no result, so ``make pnr`` has not been
run as a whole:

.. list-table:: Layout builds that fail or have no result
   :header-rows: 1
   :widths: 24 76

   * - Build
     - Best stage reached
   * - ``pnr-append-write``
     - with the pins on four layers and the clock pin kept apart, detailed routing
       has one violation open from its 17th iteration to its 57th, at 6.1 GB, and had
       not ended 90 minutes after the start of the build. At 10% utilization with
       pins on M4 and M5 it routed with two violations at the clock pin and met
       timing at both corners (WC setup +0.583 ns, BC hold +0.050 ns).
   * - ``pnr-walk-out``
     - at 40%, detailed routing at 11.9 GB halfway through its first pass; at 30%,
       60% through its first pass with 3,883 violations open at 14.5 GB, stopped
       because the machine's memory ran short with other builds beside it
   * - ``pnr-append-read`` on the present RTL
     - stopped in detailed routing because the machine's memory ran short, so the
       routed build in the table is from an RTL with four bypass slots
