`verilator_config

// The top-level builds inline the read and check-node modules of the core,
// whose loops stay rolled. Verilator emits the code of each instance of an
// out-of-line module on its own anyway, and the inlined builds compile faster
// and run as fast.
inline -module "btn_core_read"
inline -module "btn_cnu_check"
