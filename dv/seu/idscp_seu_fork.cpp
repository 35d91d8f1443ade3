// idscp_seu_fork.cpp: process control of the SEU bench's batch mode (doc/seu.rst, "Cost of a
// campaign"), DPI-C functions imported by idscp_seu_pkg.
//   idscp_seu_fork(log, timeout_s): copies the simulation process (fork): the copy holds the
//     whole simulation state of this instant (model, testbench, scheduler). Returns 0 in the
//     copy, whose standard output and error then go to the file log (created or truncated) and
//     which is ended by SIGALRM after timeout_s seconds of wall clock; returns the copy's
//     process id in the original, or -1 when the copy or its log cannot be made. Buffered
//     output is written out first, so that neither process prints the other's lines.
//   idscp_seu_reap(block, status): waits for one copy to end (block 0: only if one has ended);
//     returns its process id (0: none ended yet, -1: no copy left) and its status: the exit
//     status 0..255, or 256 + the signal number when a signal ended it.
// The model is single-threaded (no --threads), so the copy has every thread of the original.
#include <cstdio>
#include <fcntl.h>
#include <signal.h>
#include <sys/wait.h>
#include <unistd.h>

extern "C" int idscp_seu_fork(const char* log, int timeout_s) {
    std::fflush(nullptr);
    const pid_t pid = fork();
    if (pid != 0) return (pid < 0) ? -1 : static_cast<int>(pid);
    const int fd = open(log, O_WRONLY | O_CREAT | O_TRUNC, 0644);
    if (fd < 0) _exit(125);
    if (dup2(fd, STDOUT_FILENO) < 0 || dup2(fd, STDERR_FILENO) < 0) _exit(125);
    close(fd);
    signal(SIGALRM, SIG_DFL);
    alarm(static_cast<unsigned>(timeout_s));
    return 0;
}

extern "C" int idscp_seu_reap(int block, int* status) {
    int st = 0;
    const pid_t pid = waitpid(-1, &st, block ? 0 : WNOHANG);
    if (pid <= 0) {
        *status = 0;
        return (pid == 0) ? 0 : -1;
    }
    *status = WIFEXITED(st) ? WEXITSTATUS(st) : 256 + (WIFSIGNALED(st) ? WTERMSIG(st) : 0);
    return static_cast<int>(pid);
}
