// Every module includes the shared header, and each uses only part of it.
--suppress-warnings ../include/kpu_defs.vh
// The slice takes only the ratio minimum from the resolver's function file.
--suppress-warnings ../resolve/kpu_resolve_min.vh
