==========================
Receive equalizer, ib_rxeq
==========================

The documents of ``ib_rxeq_top`` are listed in the following table, in the
order in which a new reader would take them.

=============================  ====================================================
Document                       Content
=============================  ====================================================
Architecture                   units, streams, sizes, latency and timing budgets
Interface specification        ports, streams, configuration, register map,
                               resets, errors and concurrent requests
Unit specifications            bit-exact arithmetic and latency of each unit, one
                               document per unit in the units folder
Design review                  faults found in the architecture and their fixes
Test plan                      cases, the tests that cover them, cover points
=============================  ====================================================
