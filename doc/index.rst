Loge-MMSE
=========

.. toctree::
   :maxdepth: 1

   interface
   registers
   arith_common
   arith_front
   arith_inv
   arith_wgen
   arith_track
   arith_back
   accuracy
   model
   verification
   formal
   timing
   design_review
   known_issues
