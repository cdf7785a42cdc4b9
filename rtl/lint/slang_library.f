// The library blocks are linted on their own, where no parent uses them.
-Wno-unused-def
