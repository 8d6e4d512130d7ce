dv/tb/pg_remote_bitbang.c
