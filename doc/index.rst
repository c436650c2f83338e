Gondar-LDPC
===========

.. toctree::
   :maxdepth: 2

   overview
   interface
   datapath
   layer_order
   queues
   parser
   scheduling
   llr_pool
   host_dma
   frontend
   harq
   engine
   output
   verification
   vectors
   timing
   design_review
