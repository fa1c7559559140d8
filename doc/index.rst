Insch-MMU
=========

.. toctree::
   :maxdepth: 2

   interface
   design_review
   test_plan
   model
   formal
