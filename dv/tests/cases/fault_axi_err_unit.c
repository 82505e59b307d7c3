// fault_axi_err_unit.c: fault_axi_err.c with NMI_EN.UNC set: the SLVERR of the posted store
// and the DECERR of the load each give an NMI for their uncorrected entry (the load's NMI
// comes on top of its precise access fault; both return), beside the lost store's fatal one.
#define AXI_ERR_UNC 1u
#include "fault_axi_err.c"
