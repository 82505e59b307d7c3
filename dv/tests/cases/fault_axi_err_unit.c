// fault_axi_err_unit.c: fault_axi_err.c with NMI_EN.UNC set: the SLVERR of the posted store
// and the DECERR of the load each give one entry and one NMI (the load's NMI comes on top of its
// precise access fault; both return).
#define AXI_ERR_NMIS 2u
#include "fault_axi_err.c"
