Moulins-QEC
===========

.. toctree::
   :maxdepth: 1

   decoder
   interface
   microarchitecture
   verification
   formal
   test_plan
   coverage
   accuracy
   mutation
   design_review
   known_issues
