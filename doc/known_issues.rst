=========================
Beaufort-HTM Known Issues
=========================

1. Open Issues
==============

Each failing test, missed target and feature not yet built is kept below as
one bullet line of the form "- ``<test-name>``: <reason>", which the test
runner reads. A feature not yet built is listed as "- feature: <what>: not yet
built".

- ``dr3_push_vs_fwdgets``: a FwdGetS that meets a transactional store 2 to 5 cycles after it leaves the transaction active with no ownership request, and the COMMIT is never answered
- ``dr7_l2_fill_vs_inv``: a transactional load served by an L2 hit is answered with the old data after an Inv of its line was acknowledged, with no abort (read-set line lost)
- ``dr8_outstanding_peak``: 31 fabric requests outstanding at the peak (15 GetS, 16 GetX) where 32 are expected, because the drain miss of the first store takes one of the 16 L1 miss entries and a load miss is refused
- feature: top-level testbench ``tb_top`` with the five performance tests: not yet built
- feature: line and branch coverage run: not yet built
- feature: mutation table and runs: not yet built
- feature: place and route of the layout build: not yet built
