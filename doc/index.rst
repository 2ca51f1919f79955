==========
Mellen-OLT
==========

Mellen-OLT is the upstream scheduling and control plane of one 10 Gb/s PON
port of an OLT, in a TDMA and an OFDMA build.

.. toctree::
   :maxdepth: 2

   specification
   interface
   registers
   protocol_models
   design_review
   verification
