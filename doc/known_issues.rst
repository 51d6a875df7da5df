=========================
Beaufort-HTM Known Issues
=========================

1. Open Issues
==============

Each failing test, missed target and feature not yet built is kept below as
one bullet line of the form "- ``<test-name>``: <reason>", which the test
runner reads. A feature not yet built is listed as "- feature: <what>: not yet
built".

- ``dr3_push_vs_fwdgets``: the COMMIT after a clean-copy push that meets a FwdGetS is never answered
- ``dr8_outstanding_peak``: at most 8 fabric requests are seen outstanding where 32 are expected
- ``sr5_conflict_data_latency``: a conflicting forward that needs data is answered after 9 cycles, the limit is 8
- ``corner_equal_level``: the CRU checker's decide_exclusive assertion fails on a decision payload sampled without its valid
- ``corner_abort_retry_fill``: the CRU checker's decide_exclusive assertion fails on a decision payload sampled without its valid
- ``corner_l2_evict_rset``: the CRU checker's decide_exclusive assertion fails on a decision payload sampled without its valid
- feature: top-level testbench ``tb_top`` with the five performance tests: not yet built
- feature: line and branch coverage run: not yet built
- feature: mutation table and runs: not yet built
- feature: place and route of the layout build: not yet built
