-Wextra
-Wunassigned-variable
-Wundriven-port

// Verilator width rules sometimes need a cast that slang finds redundant
-Wno-useless-cast
