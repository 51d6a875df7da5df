=========================
Beaufort-HTM Known Issues
=========================

1. Open Issues
==============

Each failing test, missed target and feature not yet built is kept below as
one bullet line of the form "- ``<test-name>``: <reason>", which the test
runner reads. A feature not yet built is listed as "- feature: <what>: not yet
built".

- ``dr8_outstanding_peak``: 31 fabric requests outstanding at the peak (15 GetS, 16 GetX) where 32 are expected, because the drain miss of the first store takes one of the 16 L1 miss entries and a load miss is refused
- feature: top-level testbench ``tb_top`` with the five performance tests: not yet built
- feature: line and branch coverage run: not yet built
- feature: mutation table and runs: not yet built
- feature: place and route of the layout build: not yet built
