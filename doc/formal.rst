Formal proofs
=============

The proofs run under SymbiYosys on the formal build (2 ports, 2 classes,
4 banks of 8 pages, 32 pages in all, selected by ``ISM_BUILD_FORMAL``). You
run them all with ``make -C formal all``, which fails unless every task ends
in PASS. Work folders and logs are placed in ``build/formal/``.

Page allocator
--------------

The harness ``formal/ism_alloc_formal.sv`` instantiates ``ism_alloc`` with its
four banks and replaces the link memory with an array of 8 entries per bank
that answers list reads after ``LINK_READ_LATENCY`` cycles. It keeps one shadow
bit per page, set when a page is popped and cleared when its free is accepted.

==================  ==============================================================
Assertion           Meaning
==================  ==============================================================
``a_pop_not_live``  A popped page is never live, so no page is handed out twice.
``a_total``         ``o_free_count`` equals 32 minus the live pages.
``a_bank_total``    Each bank's free count equals 8 minus its live pages.
==================  ==============================================================

==============  ===========  ============  =====================
Task            Engine       Depth         Run time (``all``)
==============  ===========  ============  =====================
``alloc_bmc``   abc bmc3     8 cycles      7 s
==============  ===========  ============  =====================

The bounded proof is too short to reach a list pop, which starts only after
a bank's bump region has been handed out. The unbounded proof is open.
