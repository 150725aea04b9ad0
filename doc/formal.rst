Formal proofs
=============

The pending-write tracker and the KV reorder buffer are proved with SymbiYosys at
small sizes. ``make formal`` runs both proofs and fails unless each ends in a full
proof. A counterexample, an induction step that does not close, a run past its
300-second time-out or a missing ``sby`` fails the target.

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
inputs. The tracker is built with four entries and two read check ports. Addresses
keep their full 64 bits and job numbers their 6 bits.

The checker builds its own table from the reservation port alone. It stores the
job and range of each reservation at the entry that the tracker returned, and
orders the occupied entries by rank, which is the number of occupied entries
reserved before each one. The holds are compared with this table, so the age matrix
of the tracker is checked against an independent ordering.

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
     - An occupied entry holds the job, first byte and last byte of its
       reservation.
   * - ``a_age``
     - For every two occupied entries, the age matrix says that the first was
       reserved before the second exactly when its rank is lower.
   * - ``a_rank_bound``, ``a_rank_unique``
     - Ranks of occupied entries are distinct and below the number of occupied
       entries. These strengthen the induction.
   * - ``a_read_hold``
     - Every read hold equals the read rule applied to the checker's table.
   * - ``a_write_hold``
     - The write hold equals the write rule applied to the checker's table, with
       age taken from the ranks.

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
     - 4 entries, 2 read checks
     - smtbmc yices
     - 8
     - proved, 23 s
   * - ``reorder``
     - 8 slots
     - smtbmc yices
     - 12
     - proved, 1 s

The times are wall-clock times of one run on a shared machine. An attempt to prove the
tracker at its shipped size (16 entries, eight read checks) did not close its
induction step within 10 minutes and is not part of the target. Progress (that an
allocated slot or entry is eventually freed) is not proved.
