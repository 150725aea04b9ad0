Formal proofs
=============

The pending-write tracker and the KV reorder buffer are proved with SymbiYosys at
their shipped sizes. ``make formal`` runs both proofs and fails unless each ends in
a full proof. A counterexample, an induction step that does not close, a run past
its 300-second time-out or a missing ``sby`` fails the target.

Every property is a clocked ``assert property`` of one expression, because the
Yosys front end (``read_slang``) does not take implications or sequences. The same
assertions run in simulation. The tracker's properties are in its bound checker
(``bza_tracker_chk``), which the tracker unit testbench compiles. The reorder
buffer's properties are in ``formal/bza_reorder_fv.sv`` for the proof and in
``bza_reorder_chk`` for simulation. Both proofs use the ``smtbmc`` engine with
Yices in prove mode, so each result is a k-induction proof, not a bounded one.

Reset is asserted in the first cycle of every trace and is free afterwards, so
resets in mid-operation are covered. Rules that the environment must keep are
assumptions in the proof and assertions in simulation. The checker switches
between the two with the ``FORMAL`` macro.

Write tracker
-------------

The proof top (``bza_tracker_proof``) connects the tracker's interfaces to free
inputs. The tracker is built at its shipped size, with ``TRACK_ENTRIES`` (16)
entries and ``NUM_READ_CHECKS`` (8) read check ports. Addresses keep their full 64
bits and job numbers their 6 bits.

The checker builds its own occupied set from the reservation, free and release
ports. It does not copy the table. It watches one entry and one pair of entries
instead. For the watched entry it stores the job, first byte and last byte of the
latest reservation returned at that entry. For the watched pair it keeps one bit
that is set when the second entry is reserved and cleared when the first is
reserved. The bit therefore tells which of the two was reserved earlier. Neither
uses the tracker's age matrix or its choice of the lowest vacant entry.

In the proof the watched entry and the two entries of the pair are registers with
no reset that keep their value. The solver picks them with the rest of the initial
state, in the base case and in the induction step, so the proof holds for every
entry and every pair of entries. In simulation the checker watches all 16 entries
and all 256 ordered pairs.

The holds are compared with the read and write rules applied to the tracker's own
registers. Because ``a_occupied``, ``a_contents`` and ``a_age`` prove that these
registers match the reservations for every entry and pair, the holds match the
rules applied to the reservations. Each of the eight read check ports has its own
assertion, and no argument about identical ports is needed. The occupied set of
the checker drops the entries of a released job by comparing the tracker's job
registers, which ``a_contents`` ties to the reservations.

.. list-table:: Tracker assumptions
   :header-rows: 1
   :widths: 25 75

   * - Name
     - Rule
   * - ``free_legal``
     - ``free_entry`` names an occupied entry below ``ENTRIES`` whenever
       ``free_valid`` is set.
   * - ``ranges_ordered``
     - The first byte is not above the last byte on the reservation port and on
       every valid check port.

.. list-table:: Tracker properties
   :header-rows: 1
   :widths: 25 75

   * - Name
     - Property
   * - ``a_quiet_in_reset``
     - ``rsv.ready`` is low during reset.
   * - ``a_ready_full``
     - Out of reset, ``rsv.ready`` is low exactly when every entry is occupied.
   * - ``a_entry_vacant``
     - A reservation handshake returns an entry below ``ENTRIES`` that is not
       occupied, so no entry is given twice and the table never holds more than
       ``ENTRIES`` ranges.
   * - ``a_occupied``
     - The tracker's occupied set equals the checker's, after any mix of
       reservation, free and release in one cycle.
   * - ``a_contents``
     - The watched entry, while occupied, holds the job, first byte and last byte
       of its latest reservation.
   * - ``a_age``
     - For the watched pair of distinct occupied entries, the age matrix says that
       the first was reserved before the second exactly when it was.
   * - ``a_read_hold``
     - Each of the eight read holds equals the read rule applied to the table.
   * - ``a_write_hold``
     - The write hold equals the write rule applied to the table and the age
       matrix.

The proof closes at depth 2. Yosys samples each clocked assertion and assumption
in a register. At depth 1 the induction step therefore assumes the properties only
of those registers, and it fails on ``a_contents``.

Reorder buffer
--------------

The reorder buffer (``bza_reorder``) is the proof top, at the geometry of the
package (8 slots of 32 beats). The two RAM banks are read as black boxes and cut,
so their outputs are free, because no property depends on data. The properties are
bound to the buffer with ``formal/bza_reorder_fv.sv``. They read the slot count,
the head slot and the allocated-slot vector, and find the tail as the head minus
the count, as ``bza_reorder_chk`` does.

The only assumption is that ``alloc`` is set only while ``can_alloc`` is high.
Releases, dropped bursts, beats and ``busy`` are left free, so the bookkeeping is
proved for any order of these inputs.

.. list-table:: Reorder buffer properties
   :header-rows: 1
   :widths: 25 75

   * - Name
     - Property
   * - ``a_count``
     - The slot count (head minus tail) equals the number of allocated slots.
   * - ``a_ring``
     - The slot count never exceeds the number of slots, and the allocated slots
       are exactly the slots from the tail up to the head. No slot is lost or
       allocated twice.
   * - ``a_alloc_vacant``
     - While ``can_alloc`` is high, the slot at the head is not allocated.

Results
-------

.. list-table::
   :header-rows: 1
   :widths: 20 30 20 10 20

   * - Proof
     - Size
     - Engine
     - k
     - Result
   * - ``tracker``
     - 16 entries, 8 read checks
     - smtbmc yices
     - 2
     - proved, 13 s
   * - ``reorder``
     - 8 slots
     - smtbmc yices
     - 12
     - proved, 1 s

Both results were measured by ``make formal``. The times are wall-clock times of
one run on a shared machine.

Progress is not proved. The tracker frees an entry only when the append path frees
or releases it after the write responses return. A bound on how long an entry stays
occupied depends on the append path and the memory. The same holds for the
slots of the reorder buffer.
