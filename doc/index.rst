Moulins-QEC
===========

.. toctree::
   :maxdepth: 1

   decoder
   interface
   microarchitecture
   verification
   test_plan
   design_review
   known_issues
