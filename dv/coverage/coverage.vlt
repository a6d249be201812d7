`verilator_config

// Bench code gets no line or branch counters. Its cover properties are user
// points and stay, and the smaller coverage table keeps the build short.
coverage_off -file "dv/*"
