Jerez-ICE specification
=======================

Jerez-ICE is a multi-context AES-GCM and GMAC engine IP with descriptor queues over
scatter-gather AXI4 DMA, an inline AXI4-Stream MACsec port, a key-load port and APB4
registers, with key import by AES key wrap, AES-CMAC and (zonal-gateway) AES-XTS, configured
by parameters (zonal-gateway and body-controller configurations).

.. toctree::
   :maxdepth: 2

   architecture
   formats
   registers
   interfaces
   integration
   units/common
   units/aes
   units/ghash
   units/tag
   units/sched
   units/rdma
   units/wdma
   units/fmt
   units/chain
   units/cmac
   units/xts
   units/route
   units/ctx
   units/regs
   units/stream
   units/safety
   model
   verification
   testplan
   coverage
   synthesis
   build
