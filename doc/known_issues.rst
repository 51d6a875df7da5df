=========================
Beaufort-HTM Known Issues
=========================

1. Open Issues
==============

Each failing test, missed target and feature not yet built is kept below as
one bullet line of the form "- ``<test-name>``: <reason>", which the test
runner reads. A feature not yet built is listed as "- feature: <what>: not yet
built".

- feature: top-level testbench ``tb_top`` with the five performance tests: not yet built
- feature: line and branch coverage run: not yet built
- feature: mutation table and runs: not yet built
- feature: place and route of the layout build: not yet built
