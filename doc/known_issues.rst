Known issues
============

The tests below are expected to fail, each for the reason given. They still run in ``make test``.
The failure of one is counted as known and does not fail the target, and a pass is printed, so
that its line can be removed. The first column holds the test's name from ``dv/tests.list``,
between double backquotes, and covers every simulator and seed of that test.

==============================  ================================================================
Test                            Reason
==============================  ================================================================
``top_soft_flush``              A soft flush also marks the event whose records have already
                                left: its trailer carries the flushed bit next to its full track
                                count, and the flushed-events counter counts it.
==============================  ================================================================
