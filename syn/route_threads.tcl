# Detailed router threads
puts "route_threads: $::env(LGM_ROUTE_THREADS) threads for detailed routing"
set_thread_count $::env(LGM_ROUTE_THREADS)
