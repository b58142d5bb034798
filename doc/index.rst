Garganey-MIMO
=============

.. toctree::
   :maxdepth: 2

   interface
   microarchitecture
   units/ingest
   units/gram
   units/inverter
   units/ldl_core
   units/state_mem
   units/det_seq
   units/linear_det
   units/soft_sym
   units/demapper
   units/llr_assembler
   units/drsd
   units/perm_chol
   units/drsd_front
   units/sic
   units/drsd_pair
   physical
   numerics_study
   verification
   design_review
