// Binds the communicator table assertions
bind erm_comm_table erm_comm_table_chk u_chk (.*);
