Quantock-D2D verification plan
==============================

The design is verified at two levels. Each unit with state that the top level reaches only rarely has a testbench of
its own in ``dv/unit``, and the two-die testbench in ``dv/top`` joins a host and a home instance through a PHY model
with bit flips, lane degrade, retrains and sideband delay, beside memory-controller, tag-line, AXI memory and stream
models. A transaction-level reference model, written from the interface specification, predicts every completion,
read line, tag result, fault record, AXI beat and response and stream byte, and zlib's CRC-32 checks every
transmitted half. Bound checkers in ``dv/chk`` carry the assertions of the handshakes, queues and invariants, and
run in every test.

Every test runs on a fixed seed and starts from random register and RAM contents. You run the whole plan with
``make test``. A test that fails because of a design fault that is not yet fixed stays in the lists and is named,
with its reason, in ``dv/top/known_issues.txt`` or ``dv/known_issues.txt``.

Requirements and their tests
----------------------------

The table names the top-level tests of ``dv/top`` (``name:seed`` in its ``Makefile``) that cover each requirement.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requirement
     - Tests
   * - Every message delivered exactly once, in per-channel order, across replays and retrains
     - ``random_coherent``, ``errors``, ``errors_heavy``, ``errors_long``, ``retrain``, ``retrain_nested``,
       ``axi_mixed_errors``, ``axi_degrade``
   * - Every check or fetch sees the last tag stored to its granule
     - ``tag_random_sync``, ``tag_random_async``, ``tag_random_evict``, ``tag_fetch_then_store``,
       ``tag_range_ops``
   * - Credits are conserved
     - ``retrain_credits``, ``degrade_retrain_credits``, ``fatal_credit``, and the credit checker in every test
   * - The corrupted flit holds the only ack for a full replay buffer
     - ``full_buffer_ack``, ``full_buffer_timer``
   * - A NAK arrives across sequence wrap
     - ``seq_wrap``
   * - A partial tag store hits a line whose fill and victim write-back are both pending
     - ``tag_partial_store_fill_victim``
   * - A sync-mode mismatching write has a same-line read queued behind it
     - ``tag_sync_mismatch_read_behind``
   * - A retrain arrives during lane degrade with credits outstanding
     - ``degrade_retrain_credits``, ``degrade_retrain_in_resync``
   * - AXI bursts of every type, size and length, 4 KB boundary, narrow and unaligned, sparse and empty strobes
     - ``axi_directed``, ``axi_random``, ``axi_burst_edges``
   * - 64 AXI IDs in flight, per-ID order
     - ``axi_ids``, ``axi_random_stall``
   * - AXI and stream from both dies mixed with coherent traffic, with errors, retrains and degrade
     - ``axi_mixed``, ``axi_mixed_errors``, ``axi_degrade``, ``stream_random``
   * - Link reset and reset of either die with traffic outstanding
     - ``link_reset``, ``reset_host``, ``reset_home``, ``axi_link_reset``, ``axi_reset_host``, ``axi_reset_home``,
       ``axi_reset_reopen``, ``stream_reset``, ``tag_reset_home``, ``tag_link_reset_stores``, ``lp_reset``
   * - A transfer at each port in the first cycle after each reset
     - ``first_cycle``, ``axi_first_cycle``, ``axi_first_cycle_out``, ``tag_first_cycle``
   * - Low power entry, drain and wake, with coherent, AXI and stream traffic outstanding
     - ``lp_entry_exit``, ``lp_both``, ``lp_peer_streams``, ``lp_port_at_drain_end``, ``lp_drain_faults``,
       ``lp_wake_one_sided``, ``lp_axi``
   * - Sideband at its stated latency and rate limits
     - ``retrain_slow_sideband``, ``late_seq_sync``, ``resync_sideband_limits``, ``resync_sideband_limits_x8``
   * - Replay-buffer SECDED, corrected and uncorrectable
     - ``rb_corrected``, ``rb_uncorrectable``
   * - Tag cache SECDED, fault ring and its overflow
     - ``tag_ecc_single``, ``tag_ecc_double``, ``tag_fault_overflow``, ``counters``
   * - Fatal link errors
     - ``fatal_encoding``, ``fatal_credit``, ``fatal_retrain``, ``fatal_retrain_oneway``, ``fatal_peer``

Measured targets
----------------

The target checks run in the same folder and print a ``TARGET`` line each. They are ``targets_latency``,
``targets_throughput``, ``targets_goodput``, ``targets_tag_flush``, ``targets_tag_checked_throughput``,
``targets_axi_rate``, ``targets_axi_latency`` and ``targets_axi_share``. The README gives their last results.

Cover points
------------

``make coverage`` reports every cover property of the checkers and five corner-case points of
``dv/cov/qd_cov_points.sv``: a corrupted flit at a full replay buffer, a NAK whose replay crosses the sequence wrap,
a partial tag store on a line whose fill waits behind its victim write-back, a retrain at x8 with credits
outstanding, and a sync-mode mismatching write with a same-line access waiting on it. The target fails when a point
is never hit. It also reports line and branch coverage of ``rtl/`` over every testbench, with the exclusions and
their reasons in ``dv/cov/exclusions.txt``.

Other checks
------------

``make formal`` proves the properties listed in the formal proofs document. ``make mutants`` plants each row of the
table in ``dv/mutants/mutants.tsv`` in a copy of the RTL and runs the row's test, which must fail. ``make model`` runs
the Murphi models of the link, low power and the tag cache pipeline in ``dv/model``, outside CI.

Tag cache scenarios
-------------------

The tag cache scenarios ``walk_drop_behind_miss`` and ``writeback_turn_in_step`` in ``dv/unit/tagc`` were written
for two faults that the design document describes under Model check and Replacement. Neither fault was ever
committed. The first tag cache RTL (commit 543a3a6) already lets the walker act only on a way that is neither pinned
nor held. The write-back turn came in with its hold of up to 15 cycles in one commit (f26cb8e). Before it, write-back entries went to the lowest requesting bank,
with no turn to keep step with. No older RTL can therefore show either scenario failing.

Each fix was instead taken out of a copy of the RTL of commit 1c11503 by a one-line fault, a deliberate test bug
listed in ``dv/mutants/planted.tsv``, and the scenario was run on that copy with ``+seed=1`` by
``python3 dv/mutants/plant.py tagc_walk_pinned tagc_turn_no_hold``. Both scenarios pass on the unchanged copy.

.. list-table:: Tag cache scenarios on the faulted copies
   :header-rows: 1

   * - Scenario
     - Fault
     - Result
   * - ``writeback_turn_in_step``
     - The turn moves on every cycle, with no hold for a refused bank (``qd_tagc.sv``)
     - Fails: a store to set 52 gets no result within 2,000 cycles after the write responses resume
   * - ``walk_drop_behind_miss``
     - The walker acts on a pinned or held way (``qd_tagc_bank.sv``)
     - Passes, so the scenario does not catch the fault it was written for
