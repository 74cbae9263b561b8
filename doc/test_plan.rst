Test plan
=========

Every test is self-checking. Expected values come from the reference model in
``dv/ref`` or from an independent model inside the testbench, written from
the interface specification, never from the design. Each test runs with
assertions on, from a random initial state and on a fixed seed, and has a
cycle watchdog. The lists ``dv/*/tests.txt`` name the tests that ``make test``
runs and the simulators each runs in.

Unit tests
----------

================== ==================================================================
Test               What it shows
================== ==================================================================
bank_port          Functional traffic on the three port types against a logical
                   memory with random repairs loaded through the chain, exact cycle
                   and content of fail reports, X blocking, reset under traffic
tb_cnm_march       Operation sequence and counts of every ROM algorithm on every type
                   (5n, 6n, 10n, 17n), both address orders, every background, tables
                   with descending, either and pause elements, hold without skipping
tb_cnm_sched       Session membership under budgets 1, 16 and 32, distinct lanes in
                   every session, retest and rerun sessions, power-on with and
                   without BIST, on-demand runs, command errors, reset in mid-flow
RA unit tests      Seeded repairable fault maps delivered in March C- order with an
                   independent repairability check, and the directed cases of the
                   repair model and the repeat-run rule
tb_cnm_signature   Worked LFSR and MISR example, all 18 stuck-at faults, aliasing
                   at widths 4 and 8, fuse check against a software model
tb_cnm_fuse_ctrl   Record loading and apply rules, programming with read-back,
                   reset at every step of a record's programming, eFuse full
tb_cnm_repair_dist Chain load and check, a broken chain, image port arbitration
tb_cnm_result_file Clear, writes and reads under reset
access_path        Every TAP instruction, IDCODE, BYPASS length, register map,
                   each domain's reset alone in mid-access, stopped TCK at trst_n
================== ==================================================================

Top-level tests
---------------

The top-level tests drive ``cnm_mbist_factory`` through the TAP BFM, the cache
controller BFM, the eFuse model and the fault-injecting SRAM models, and check
every result against the reference model. They are listed in
``dv/top/tests.txt``, ``dv/topmarch/tests.txt`` and ``dv/vinfra/tests.txt``.

Planned for the field build
---------------------------

These cases cover rules already in the specification for units that are not
built yet. They are not tests yet.

* Online March B slice with a snoop and a write hit between every pair of
  operations on one word, checked against the model (R1).
* A transition fault that lets a cell rise but not fall, hit by an online
  slice: functional reads keep returning the last functional write, and the
  spare row receives the true word (R13).
* An address-decoder fault that makes a word read fully inverted in an online
  slice: the signatures differ, the locating rerun finds the address and the
  row is repaired (R15).
* A restore with the device writing the word under restore at least once per
  starvation interval: the slice ends within its retry bound (R16).
* Recorder loss runs under saturating eight-bank bursts, with contiguous
  sequence numbers (R9). Way-lock grant under unbounded writes (R10).
