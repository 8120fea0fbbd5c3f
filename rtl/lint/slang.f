// Every module includes the shared header, and each uses only part of it.
--suppress-warnings ../include/kpu_defs.vh
