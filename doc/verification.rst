Verification
============

The top-level testbench drives ``sj_top`` through its ports only and checks
it against a transaction-level reference model written from the interface
specification. The harness is C++ around the Verilator model and is built
once per build (``make build/top_small/Vtb``). One binary holds every test,
and ``+test=<name>`` selects one. Each test runs on a fixed seed, which
``+seed=<n>`` overrides. ``make test`` runs the list in ``dv/top/tests.mk``.

Testbench
---------

The harness is a set of cycle-based agents that run together in every
clock cycle.

.. list-table::
   :header-rows: 1

   * - Agent
     - Job
   * - ingress drivers
     - one per direction, send chunks of 1 to 4096 bytes with random gaps,
       junk in the unused bytes of the last beat, and optional framing faults
   * - descriptor driver
     - posts descriptors in order and holds one back until its context is
       free, which is one cycle after the ``io_end`` beat of the previous I/O
   * - egress receivers
     - one per direction, with ``tready`` always high, random or in bursts
   * - scoreboard
     - compares every egress beat with the model: data, ``tlast``, context,
       byte count, error flag, ``io_end``, chunk order and zeros past the end
       of the chunk
   * - APB master
     - APB4 accesses with random ``pprot``, checks ``pslverr`` and that
       there is no wait state
   * - root of trust
     - drives ``rot_kek`` and ``rot_kek_valid``
   * - watchdog
     - fails a test when no port moves for 20000 cycles while work is
       pending

The model (``dv/model``) is told about every handshake in the order the
ports see them. A descriptor is taken at its handshake and a chunk at its
first beat, and the model returns the egress chunk that the chunk must
produce. OpenSSL supplies every expected value: XTS-AES-128 and -256 over
the whole unit, sliced to the blocks the chunk completes, and AES key wrap
for the staging registers. Register reads are compared under a mask that
leaves out fields whose timing the specification does not fix (busy bits,
slot generations, which must only change when the model says so).

Tests keep the outcome independent of timing. Namespace and slot commands
are given only when the affected data has drained, and a new I/O is posted
on a context only after its previous I/O has left. A test that needs a
command in flight (a load aborted by a zeroize, a load into a closing slot)
accepts each outcome the specification allows and prints which one it saw.

Every mismatch stops the test with the direction, context, chunk number,
beat, and the expected and seen values. ``+keep_going`` prints each
mismatch and carries on, and ``+trace`` prints every descriptor and chunk.

Test plan
---------

.. list-table::
   :header-rows: 1

   * - Feature or case
     - Test
     - Cover points
   * - XTS-AES-128 and -256 encryption and decryption
     - ``basic_enc``, ``basic_dec``
     - both key sizes with 512-byte and 4 KiB units, chunks of one unit
       and of many units
   * - decryption of an encryption
     - ``roundtrip``
     - 24 I/Os on rotation and linear scopes, random units and chunking
   * - chunks ending on any byte, carry records, egress byte count
     - ``chunk_any_byte``
     - chunk ends on all 16 offsets of a block and every offset of a beat,
       1-byte chunks, 4095 plus 1
   * - interleaved contexts and record forwarding
     - ``interleave``
     - X-Y-X with a 1-byte and a 32-byte Y, X-Y-Z-X, a unit whose first
       block completes in a later chunk, 160 random I/Os on 64 contexts
   * - first beat right after the descriptor
     - ``first_beat_after_desc``
     - first beat accepted in the cycle after the handshake, in both
       directions and with a mid-unit start
   * - new I/O after open bytes
     - ``new_io_after_carry``
     - after an overrun, after a failed I/O, after a reset with open bytes
   * - short units
     - ``short_units``
     - 4 KiB chunks of 16-byte and 32-byte units, a slot change at every
       unit
   * - linear and rotation scopes
     - ``scopes``
     - linear boundaries, rotation with m = 3 up to N = 2^64 - 1, every m
       from 1 to 16, a unit past the last N (11), running off N = 2^64 - 1
       (15)
   * - namespace commit checks
     - ``scopes``
     - results 1 to 7, the 2^36 and 2^44 limits exactly met and exceeded,
       16 MiB units
   * - descriptor checks and refusals
     - ``errors``, ``scopes``
     - codes 1, 2, 4, 5 and 6, the three refusal causes, ``DESC_ERR``
       keeping the first refusal
   * - idle, wrong-direction and out-of-range chunks
     - ``errors``
     - codes 7 and 8, ``GLOBAL_ERR``, the running I/O continuing
   * - overrun
     - ``errors``, ``new_io_after_carry``
     - code 9 with held bytes
   * - framing faults
     - ``errors``
     - byte counts 0 and 4097, early ``tlast``, missing ``tlast``, context
       and byte count changing inside a chunk, both directions
   * - namespace rewritten with an I/O in flight
     - ``recommit_in_flight``
     - recommit between units, inside a unit and before any data (12),
       disable between units (1), both directions
   * - key load and unwrap
     - ``key_load``
     - RFC 3394, section 4.6 vector, load results 1 to 8, ``PSLVERR`` before
       ``km_ready`` and while a load runs, staging registers reading zero
   * - zeroize
     - ``zeroize_traffic``, ``key_load``
     - done within 96 cycles under full traffic with AES-128 and AES-256
       contexts alternating, a slot zeroized between two units (13), a load
       aborted by a zeroize
   * - key clearing
     - ``key_clear`` (the build with every signal public)
     - no 32-bit word of a slot's ``K``, ``K_T``, reverse material or any of
       their round keys in any signal after its zeroize, with no traffic
       after the zeroize and with another slot's traffic running, nor of a
       refused key or of the KEK round keys after a refused or aborted
       load. The same scan finds the words while traffic runs and before
       the zeroize.
   * - reset
     - ``reset_mid_traffic``
     - reset in mid-traffic, between the APB setup and access phases and
       during a key load, a beat on both ingress ports, a descriptor and an
       APB access in the first cycle after reset
   * - random initial state
     - ``random_start``
     - every status register, slot, namespace and context clean after
       reset, carry records of every context
   * - register map and interrupt
     - ``regs``
     - every strobe pattern, reserved bits, ``PSLVERR`` cases, W1C bits,
       ``irq`` against ``IRQ_STATUS`` and ``IRQ_ENABLE``
   * - throughput
     - ``throughput_small``, ``throughput_large_4k``,
       ``throughput_large_512``
     - both directions busy, 512-byte chunks, figure printed
   * - latency
     - ``latency``
     - first and later blocks of a chunk with an idle engine, figure
       printed
   * - alpha jump
     - ``alpha_jump``
     - random j in 512-byte and 4 KiB units, j = 2^20 - 1
   * - reference model
     - ``model_selftest``
     - IEEE 1619 XTS-AES-128 vector 2, RFC 3394 section 4.6, a second XTS
       built from AES-ECB, commit checks, error accounting

Ciphertext stealing and abort have no test yet because the specification
does not describe their behaviour at the ports. The large build runs a
subset of the tests (the data tests, errors, latency and its two throughput
tests). ``dv/known_issues.txt`` names the tests that are expected to fail
and why, and it is empty today.

Assertions
----------

``rtl/chk/sj_top_chk.sv`` is bound into ``sj_top`` and sees only its ports.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Rule
   * - ``quiet_in_reset``
     - in reset no ``tready``, ``desc_ready``, ``pready``, egress
       ``tvalid`` or ``irq``
   * - ``ready_after_reset``
     - both ingress ports ready in the first cycle after reset
   * - ``apb_no_wait``
     - ``pready`` in every access phase
   * - ``*_out_stable``
     - egress beat and sideband held while stalled
   * - ``*_out_bytes_range``
     - egress byte count from 1 to 4111
   * - ``*_out_side_constant``
     - context, byte count and ``io_end`` constant over a chunk
   * - ``*_out_last_on_count``
     - ``tlast`` exactly on the beat the byte count calls for
   * - ``*_out_tail_zero``
     - bytes past the end of the last beat are zero
   * - ``*_out_error_zero``
     - the last block of a beat with the error flag is zero, so a failed
       piece never carries plaintext

Model assumptions
-----------------

Where the specification leaves a choice, the model takes the reading below.
When a test and the design disagree, check this list first.

- A chunk with a byte count of 0 or above 4096 does not count against the
  I/O's bytes and leaves the held bytes in place.
- For an early ``tlast`` the beat that carries it is the offending beat.
- A chunk on the other direction's port sets code 8 and leaves the running
  I/O of the context unharmed.
- Once ``DESC_ERR`` bit 0 is cleared, the next refusal records its own
  cause and context.
- The limit check of a linear scope counts the smaller of 2^s and
  ``last - first + 1`` units per key, and the tests use ranges on which
  both readings agree.
- A namespace disable returns result 1, or 7 for a namespace at or above
  ``NumNs``.
- ``ZERO_STATUS`` done is cleared by the next zeroize command only.
- Read-write registers hold no known value after reset until they are
  written.

Coverage
--------

``make coverage`` builds every unit testbench and both top-level builds again
in ``build/cov`` with Verilator line and user coverage, runs every unit and
top-level test on the same seeds as ``make test``, and merges the results with
``verilator_coverage --write``. The report goes to ``build/cov/report.txt`` and
annotated sources to ``build/cov/annotate``.

We count lines and branches the way ``verilator_coverage`` defines them. A
line point is a block of statements or one case item, and a branch point is
one arm of an ``if`` or of a ``?:`` operator. A point is hit when any instance
in any test hits it. Continuous assignments carry no points, so structural
files such as ``sj_top.sv`` report none, and the figure says more about
control flow than about datapath expressions. Files under ``rtl/chk/`` count
only for their ``cover property`` statements, and there are none yet.

The target fails when lines or branches over ``rtl/`` fall below 90%, when a
cover property is never hit, or when a test has no binary or writes no data.
Points that no test can reach are listed in ``dv/coverage_waivers.txt`` with
their reasons: state-case default arms that no encoding reaches, the alpha
table's default arm, and an elaboration-time function of the scope resolver.

.. list-table::
   :header-rows: 1

   * - Tests
     - Lines
     - Branches
   * - unit tests only
     - 98.2%
     - 99.4%
   * - small build only
     - 97.9%
     - 98.5%
   * - large build only
     - 91.4%
     - 94.3%
   * - all, before waivers
     - 517 of 525 (98.5%)
     - 684 of 688 (99.4%)
   * - all, 12 points waived
     - 517 of 517 (100%)
     - 684 of 684 (100%)

These figures were measured by ``make coverage`` on two cores. A cold run
takes about 15 minutes, most of it building the models.
