===========
Matane-MIMO
===========

.. toctree::
   :maxdepth: 1
   :caption: Specification

   interface
   arithmetic/covariance
   arithmetic/whiten
   arithmetic/gram
   arithmetic/monitor
   arithmetic/neumann
   arithmetic/cholesky
   arithmetic/luts
   arithmetic/former
   arithmetic/apply
   arithmetic/demapper
   arithmetic/normalizer
   arithmetic/soft_mapper

.. toctree::
   :maxdepth: 1
   :caption: Units

   units/registers
   units/scheduler
   units/dma
   units/apply

.. toctree::
   :maxdepth: 1
   :caption: Verification and Results

   verification
   formal
   coverage
   synthesis
   design_review
