`verilator_config

// Keep the macro models as shared modules, because inlining hundreds of tiles makes the C++ build
// take many minutes
no_inline -module "fake*"
