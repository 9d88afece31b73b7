..
   =============================================================================
   index.rst : Dalian-DSP datasheet contents
   =============================================================================

#####################################
Dalian-DSP Subcarrier Receiver (dl_top)
#####################################

.. toctree::
   :numbered:
   :maxdepth: 2

   overview
   interface
   spec/ingress
   spec/timing
   spec/interp
   spec/equalizer
   spec/carrier
   spec/frame
   spec/demap
   spec/monitor
   spec/csr
   implementation
   verification
   design_review
   known_issues
